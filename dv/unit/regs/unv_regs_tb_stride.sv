// The BAR0 test with a doorbell stride of 16 bytes.
module unv_regs_tb_stride;

  unv_regs_tb #(.DSTRD(2)) u_tb ();

endmodule
