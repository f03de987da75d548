// Array size of the top-level testbench

module chw_tb_size;
  defparam tb.u_dut.N = `CHW_TB_N;
endmodule
