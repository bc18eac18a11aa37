rtl/az_dma_arbiter.sv
rtl/az_dma_ring.sv
rtl/az_dma_event_slots.sv
rtl/az_dma_event_merge.sv
rtl/az_dma_axi_write.sv
rtl/az_dma_axi_read.sv
rtl/az_dma.sv
