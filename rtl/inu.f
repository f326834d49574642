+incdir+rtl/common
rtl/common/inu_pkg.sv
rtl/common/inu_tile_pkg.sv
rtl/common/inu_comp.sv
rtl/common/inu_expand.sv
rtl/common/inu_fifo.sv
rtl/common/inu_pack.sv
rtl/common/inu_ram_1p.sv
rtl/common/inu_ram_1r1w.sv
rtl/common/inu_ram_macro.sv
rtl/common/inu_regfile_macro.sv
rtl/common/inu_rst_sync.sv
rtl/common/inu_unpack.sv
rtl/rx/inu_rx.sv
rtl/rx/inu_rx_cond.sv
rtl/rx/inu_rx_exposure.sv
rtl/rx/inu_rx_ingress.sv
rtl/stg/inu_stg.sv
rtl/stg/inu_stg_join.sv
rtl/stg/inu_stg_queue.sv
rtl/stg/inu_stg_rd.sv
rtl/stg/inu_stg_sfifo.sv
rtl/stg/inu_stg_wr.sv
rtl/mem/inu_mem.sv
rtl/mrg/inu_log2q.sv
rtl/mrg/inu_mrg.sv
rtl/mrg/inu_mrg_blend.sv
rtl/mrg/inu_mrg_metric.sv
rtl/mrg/inu_mrg_window.sv
rtl/tnr/inu_tnr.sv
rtl/tnr/inu_tnr_front.sv
rtl/tnr/inu_tnr_back.sv
rtl/tnr/inu_tnr_ctrl.sv
rtl/tnr/inu_tnr_ramq.sv
rtl/tnr/inu_tnr_rd.sv
rtl/tnr/inu_tnr_wr.sv
rtl/snr/inu_snr.sv
rtl/snr/inu_snr_front.sv
rtl/snr/inu_snr_mean.sv
rtl/snr/inu_snr_norm.sv
rtl/snr/inu_snr_range.sv
rtl/snr/inu_snr_rows.sv
rtl/snr/inu_snr_wgt.sv
rtl/snr/inu_snr_win.sv
rtl/stat/inu_stat.sv
rtl/stat/inu_stat_valid.sv
rtl/stat/inu_stat_hist.sv
rtl/stat/inu_stat_zone.sv
rtl/csr/inu_csr.sv
rtl/csr/inu_csr_bus.sv
rtl/csr/inu_csr_sets_filter.sv
rtl/csr/inu_csr_sets_input.sv
rtl/csr/inu_csr_cfg.sv
rtl/csr/inu_csr_ctx.sv
rtl/csr/inu_csr_div.sv
rtl/csr/inu_csr_regs.sv
rtl/top/inu_top.sv
