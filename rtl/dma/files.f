rtl/dma/lgz_dma.v
rtl/dma/lgz_dma_lookup.v
rtl/dma/lgz_dma_read_issue.v
rtl/dma/lgz_dma_write_issue.v
rtl/dma/lgz_dma_rd.v
rtl/dma/lgz_dma_wr.v
rtl/dma/lgz_dma_walk.v
rtl/dma/lgz_dma_buf.v
rtl/dma/lgz_dma_page.v
