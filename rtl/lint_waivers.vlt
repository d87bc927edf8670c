`verilator_config

// the synchronizer output is the asynchronous reset of the rest of the block by design
lint_off -rule SYNCASYNCNET -file "*rtl/prim/mcs_rst_sync.sv"

// bytes 52 to 63 of a directory entry are reserved and read by nothing
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/mcs_pkg.sv" -match "*'bytes'*"

// the sign bit does not decide whether a pattern is a NaN
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/mcs_pkg.sv" -match "*'bits'*"

// the occupancy bound is constant for depths of the form 2^n - 1 and still documents the invariant
lint_off -rule CMPCONST -file "*rtl/prim/mcs_fifo.sv" -match "*limited range*"

// the aggregate lane and the result builder have no configurable size
lint_off -rule UNUSEDPARAM -file "*rtl/pred/mcs_agg_lane.sv" -match "*'Cfg'*"
lint_off -rule UNUSEDPARAM -file "*rtl/pred/mcs_result_build.sv" -match "*'Cfg'*"

// the aggregate lane reads only the value type and the bucket count of the job
lint_off -rule UNUSEDSIGNAL -file "*rtl/pred/mcs_agg_lane.sv" -match "*'job_i'*"

// the piece ends of a span word serve the interval builder
lint_off -rule UNUSEDSIGNAL -file "*rtl/pred/mcs_agg_lane.sv" -match "*'a_word_q'*"

// status and offset reach the queue through the summary, and the spans serve the aggregate lane
lint_off -rule UNUSEDSIGNAL -file "*rtl/pred/mcs_result_build.sv" -match "*'in_i'*"

// the predicate setup reads only the predicate fields of the job
lint_off -rule UNUSEDSIGNAL -file "*rtl/pred/mcs_pred_setup.sv" -match "*'job_i'*"

// the bucket cursor reads only the bucket fields of the job
lint_off -rule UNUSEDSIGNAL -file "*rtl/pred/mcs_bucket_cursor.sv" -match "*'job_i'*"

// the top carry leaves the 64-bit sum of the next piece start, which wraps like the plain operator
lint_off -rule UNUSEDSIGNAL -file "*rtl/pred/mcs_piece_walk.sv" -match "*'end_majority'*"

// the slope, quality and bucket fields of the element were used upstream of the output word
lint_off -rule UNUSEDSIGNAL -file "*rtl/pred/mcs_piece_word.sv" -match "*'elem_i'*"

// the word flags only order the pieces of one segment, which the piece walk keeps in order anyway
lint_off -rule UNUSEDSIGNAL -file "*rtl/pred/mcs_pred_eval.sv" -match "*'a_word_q'*"

// the read DMA reads only the region and watchdog fields of the shared structs
lint_off -rule UNUSEDSIGNAL -file "*rtl/rd_dma/mcs_rd_dma.sv" -match "*'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rd_dma/mcs_rd_dma.sv" -match "*'job_i'*"

// these parameters are read only by initial checks that synthesis leaves out
lint_off -rule UNUSEDPARAM -file "*rtl/front/mcs_front_end.sv" -match "*'Cfg'*"
lint_off -rule UNUSEDPARAM -file "*rtl/wr_dma/mcs_wr_dma.sv" -match "*'SizesFit'*"
