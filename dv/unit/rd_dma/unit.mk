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

# both harnesses share the bus models
$(BUILD)/unit/rd_dma/Vtb_rd_dma $(BUILD)/unit/wr_dma/Vtb_wr_dma: dv/unit/rd_dma/axi_model.h
$(BUILD)/cov/unit/rd_dma/Vtb_rd_dma $(BUILD)/cov/unit/wr_dma/Vtb_wr_dma: dv/unit/rd_dma/axi_model.h
