// DMA abort test

`timescale 1ns / 1ps

module mnr_dma_abort_tb;

  mnr_dma_tb #(.TEST_NAME("dma_abort")) u_tb ();

endmodule
