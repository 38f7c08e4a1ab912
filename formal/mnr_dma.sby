[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang mnr_pkg.sv mnr_dma_fifo.sv mnr_dma_tags.sv mnr_dma_watchdog.sv mnr_dma_pack.sv mnr_dma_write_client.sv mnr_dma_write.sv mnr_dma_read.sv mnr_dma.sv mnr_formal_reset.sv mnr_dma_formal.sv --top mnr_dma_formal
prep -top mnr_dma_formal

[files]
../rtl/pkg/mnr_pkg.sv
../rtl/host/mnr_dma_fifo.sv
../rtl/host/mnr_dma_tags.sv
../rtl/host/mnr_dma_watchdog.sv
../rtl/host/mnr_dma_pack.sv
../rtl/host/mnr_dma_write_client.sv
../rtl/host/mnr_dma_write.sv
../rtl/host/mnr_dma_read.sv
../rtl/host/mnr_dma.sv
mnr_formal_reset.sv
mnr_dma_formal.sv
