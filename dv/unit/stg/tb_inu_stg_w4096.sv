// Short run of the inu_stg testbench on the MAX_WIDTH 4096, IN_BITS 14 build.
module tb_inu_stg_w4096;

  tb_inu_stg #(
      .MAX_WIDTH  (4096),
      .IN_BITS    (14),
      .MAX_STAGGER(64),
      .SMALL      (1)
  ) u_tb ();

endmodule
