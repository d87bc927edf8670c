UNIT_TESTS += rd_dma
rd_dma_TOP := tb_rd_dma
rd_dma_FILES := dv/unit/rd_dma/rd_dma.f
rd_dma_CPP := dv/unit/rd_dma/rd_dma_main.cpp
rd_dma_ARGS := +jobs=6

UNIT_TESTS += wr_dma
wr_dma_TOP := tb_wr_dma
wr_dma_FILES := dv/unit/rd_dma/wr_dma.f
wr_dma_CPP := dv/unit/rd_dma/wr_dma_main.cpp
wr_dma_ARGS := +jobs=6
