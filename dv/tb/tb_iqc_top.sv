module tb_iqc_top;
  // The image-rejection case: 16 channels of multi-tone plus noise, channel
  // 0 at amplitude ratio 1.528 and 30 degrees, the others sweeping the phase
  // error from -35 to +35 degrees. One 2^16-frame window is estimated, the
  // set swaps in at the chirp marker and the next window is corrected. Every
  // beat is compared with the model, and image rejection is measured on the
  // corrected window as the block wrote it.
  task automatic main();
    env.reset_block(4);
    env.measure_image_rejection("iqc_accept", 65536, 45.0);
    env.finish();
  endtask
endmodule
