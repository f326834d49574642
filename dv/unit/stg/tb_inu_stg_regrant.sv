// Ring errors of the inu_stg testbench that outlive later grants of their context.
module tb_inu_stg_regrant;

  tb_inu_stg #(.REGRANT(1)) u_tb ();

endmodule
