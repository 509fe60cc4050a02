// The BAR0 test of a build without weighted round robin.
module unv_regs_tb_nowrr;

  unv_regs_tb #(.WRR_EN(1'b0)) u_tb ();

endmodule
