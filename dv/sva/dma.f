dv/sva/az_dma_align_sva.sv
dv/sva/az_axi_rd_sva.sv
dv/sva/az_axi_wr_sva.sv
dv/sva/az_dma_desc_sva.sv
dv/sva/az_dma_in_sva.sv
dv/sva/az_dma_out_sva.sv
dv/sva/az_dma_stream_sva.sv
dv/sva/az_dma_kept_sva.sv
