module tb_iqc_two;

  tb_iqc u_tb ();

endmodule
