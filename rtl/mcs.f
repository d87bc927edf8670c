rtl/core/mcs_pkg.sv
-f rtl/prim/prim.f
-f rtl/front/front.f
-f rtl/rd_dma/rd_dma.f
-f rtl/scan/scan.f
-f rtl/lane/lane.f
-f rtl/pred/pred.f
-f rtl/commit/commit.f
-f rtl/err/err.f
-f rtl/wr_dma/wr_dma.f
rtl/core/mcs_lane_slice.sv
rtl/core/mcs_top.sv
