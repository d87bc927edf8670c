rtl/pred/mcs_pred_pkg.sv
rtl/pred/mcs_float_key.sv
rtl/pred/mcs_div64.sv
rtl/pred/mcs_div_port.sv
rtl/pred/mcs_pred_setup.sv
rtl/pred/mcs_cross_div.sv
rtl/pred/mcs_window_queue.sv
rtl/pred/mcs_window_part.sv
rtl/pred/mcs_window_split.sv
rtl/pred/mcs_ramp_split.sv
rtl/pred/mcs_bucket_cursor.sv
rtl/pred/mcs_pred_eval.sv
rtl/pred/mcs_bucket_cut.sv
rtl/pred/mcs_piece_word.sv
rtl/pred/mcs_piece_walk.sv
rtl/pred/mcs_pred_lane.sv
rtl/pred/mcs_piece_span.sv
rtl/pred/mcs_result_build.sv
rtl/pred/mcs_agg_lane.sv
rtl/pred/mcs_part_arbiter.sv
