// DMA timeout test

`timescale 1ns / 1ps

module mnr_dma_timeout_tb;

  mnr_dma_tb #(.TEST_NAME("dma_timeout")) u_tb ();

endmodule
