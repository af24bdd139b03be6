// The combine path on the real scratch and the real ALU
module tb_combine_alu;

  tb_combine_scratch #(.REAL_ALU(1'b1)) u_test ();

endmodule
