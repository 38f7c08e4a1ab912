[tasks]
prove_small
prove_full
cover

[options]
prove_small: mode prove
prove_small: depth 8
prove_full: mode prove
prove_full: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
prove_small: read_slang mnr_pkg.sv mnr_dma_fifo.sv mnr_formal_reset.sv mnr_dma_fifo_formal.sv --top mnr_dma_fifo_formal -G WIDTH=4 -G DEPTH=4
prove_full: read_slang mnr_pkg.sv mnr_dma_fifo.sv mnr_formal_reset.sv mnr_dma_fifo_formal.sv --top mnr_dma_fifo_formal -G WIDTH=64 -G DEPTH=16
cover: read_slang mnr_pkg.sv mnr_dma_fifo.sv mnr_formal_reset.sv mnr_dma_fifo_formal.sv --top mnr_dma_fifo_formal -G WIDTH=4 -G DEPTH=4
prep -top mnr_dma_fifo_formal

[files]
../rtl/pkg/mnr_pkg.sv
../rtl/host/mnr_dma_fifo.sv
mnr_formal_reset.sv
mnr_dma_fifo_formal.sv
