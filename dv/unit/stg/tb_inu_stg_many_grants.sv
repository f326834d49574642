// Ring errors of the inu_stg testbench held while their context goes to many later frames.
module tb_inu_stg_many_grants;

  tb_inu_stg #(.REGRANT(2)) u_tb ();

endmodule
