// DMA reset test

`timescale 1ns / 1ps

module mnr_dma_reset_tb;

  mnr_dma_tb #(.TEST_NAME("dma_reset")) u_tb ();

endmodule
