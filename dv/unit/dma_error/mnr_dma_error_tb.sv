// DMA error test

`timescale 1ns / 1ps

module mnr_dma_error_tb;

  mnr_dma_tb #(.TEST_NAME("dma_error")) u_tb ();

endmodule
