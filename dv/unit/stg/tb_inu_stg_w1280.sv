// Short run of the inu_stg testbench on the MAX_WIDTH 1280, IN_BITS 10 build.
module tb_inu_stg_w1280;

  tb_inu_stg #(
      .MAX_WIDTH  (1280),
      .IN_BITS    (10),
      .MAX_STAGGER(8),
      .SMALL      (1)
  ) u_tb ();

endmodule
