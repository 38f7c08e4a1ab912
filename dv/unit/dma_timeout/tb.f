rtl/pkg/mnr_pkg.sv
rtl/host/mnr_dma_fifo.sv
rtl/host/mnr_dma_tags.sv
rtl/host/mnr_dma_watchdog.sv
rtl/host/mnr_dma_pack.sv
rtl/host/mnr_dma_write_client.sv
rtl/host/mnr_dma_write.sv
rtl/host/mnr_dma_read.sv
rtl/host/mnr_dma.sv
rtl/checkers/mnr_dma_chk.sv
rtl/checkers/mnr_dma_fifo_chk.sv
rtl/checkers/mnr_dma_tags_chk.sv
rtl/checkers/mnr_dma_read_chk.sv
rtl/checkers/mnr_dma_write_client_chk.sv
rtl/checkers/mnr_dma_write_chk.sv
+incdir+dv/unit/dma_common
dv/unit/dma_common/mnr_dma_tb_memory.sv
dv/unit/dma_common/mnr_dma_tb.sv
dv/unit/dma_timeout/mnr_dma_timeout_tb.sv
