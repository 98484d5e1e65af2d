// Row fetch and calibration testbench at the proof size.
module tb_snap_proof;

  tb_snap u_bench ();

endmodule
