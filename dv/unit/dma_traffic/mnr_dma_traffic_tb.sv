// DMA traffic test

`timescale 1ns / 1ps

module mnr_dma_traffic_tb;

  mnr_dma_tb #(.TEST_NAME("dma_traffic")) u_tb ();

endmodule
