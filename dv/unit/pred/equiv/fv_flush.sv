module fv_flush
  import mcs_pkg::*;
  import mcs_pred_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input job_t       job_i,
  input logic       job_start_i,
  input logic       block_take_i,
  input block_t     block_i,
  input logic       raise_i,
  input logic       in_valid_i,
  input span_word_t in_i,
  input logic       rec_ready_i
);

  // reset in the first cycle, and whenever the input asks for it
  logic boot_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    boot_q <= 1'b1;
  end

  assign rst_n = boot_q && rst_ni;

  // abort rises at any time and stays high up to and including the next job start
  logic abort_q;
  logic flush;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else if (job_start_i) begin
      abort_q <= raise_i;
    end else if (raise_i) begin
      abort_q <= 1'b1;
    end
  end

  assign flush = abort_q || job_start_i;

  // job of the cycle before
  job_t job_q;
  logic start_q;

  always_ff @(posedge clk_i) begin
    job_q <= job_i;
  end

  // the cycle after a reset counts as one after a job start, because the phase copy resets
  // and is current only once it has loaded the job
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b1;
    end else begin
      start_q <= job_start_i;
    end
  end

  logic gold_ready;
  logic gold_valid;
  record_t gold_rec;
  logic gate_ready;
  logic gate_valid;
  record_t gate_rec;

  mcs_result_build u_gold (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .job_i       (job_i),
    .job_start_i (job_start_i),
    .abort_i     (abort_q),
    .block_take_i(block_take_i),
    .block_i     (block_i),
    .in_valid_i  (in_valid_i),
    .in_i        (in_i),
    .in_ready_o  (gold_ready),
    .rec_valid_o (gold_valid),
    .rec_o       (gold_rec),
    .rec_ready_i (rec_ready_i)
  );

  mcs_result_build_mutant u_gate (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .job_i       (job_i),
    .job_start_i (job_start_i),
    .abort_i     (abort_q),
    .block_take_i(block_take_i),
    .block_i     (block_i),
    .in_valid_i  (in_valid_i),
    .in_i        (in_i),
    .in_ready_o  (gate_ready),
    .rec_valid_o (gate_valid),
    .rec_o       (gate_rec),
    .rec_ready_i (rec_ready_i)
  );

  always_comb begin
    if (rst_n) begin
      // a job ends only after its last block end has left the builder, so a job start
      // without an abort finds the builder idle, the span stage and bounds queue empty and
      // no block offered
      if (job_start_i && !abort_q) begin
        assume (!in_valid_i && !block_take_i);
        assume (!u_gold.f_valid_q && !u_gold.open_q && !u_gold.started_q && !u_gold.rec_valid_q);
        assume (!u_gold.next_valid);
      end

      // the job changes only at a job start, and the lane refuses blocks in the cycle after it
      assume (job_start_i || job_i == job_q);
      assume (!start_q || !block_take_i);

      // in the b phase the bounds of a block are queued before its first word and leave
      // with its block end
      if (!flush && u_gold.phase_b_q && (u_gold.f_valid_q || u_gold.open_q)) begin
        assume (u_gold.next_valid);
      end

      // the arbiter and the result queue drop everything under a flush, so outputs are
      // compared outside one
      if (!flush) begin
        assert (gold_ready == gate_ready);
        assert (gold_valid == gate_valid);
        assert (!gold_valid || (gold_rec == gate_rec));
      end

      // both copies agree once the job start that ends an abort has passed
      if (!abort_q) begin
        assert (u_gold.f_valid_q == u_gate.f_valid_q);
        assert (u_gold.open_q == u_gate.open_q);
        assert (u_gold.started_q == u_gate.started_q);
        assert (u_gold.rec_valid_q == u_gate.rec_valid_q);
        assert (u_gold.second_q == u_gate.second_q);
        assert (!u_gold.f_valid_q || (u_gold.f_block_end_q == u_gate.f_block_end_q &&
                                      u_gold.f_piece_q == u_gate.f_piece_q));
        assert (!u_gold.open_q || (u_gold.open_start_q == u_gate.open_start_q &&
                                   u_gold.open_stop_q == u_gate.open_stop_q &&
                                   u_gold.open_count_q == u_gate.open_count_q &&
                                   u_gold.open_at_first_q == u_gate.open_at_first_q &&
                                   u_gold.open_recovery_q == u_gate.open_recovery_q));
        assert (!u_gold.rec_valid_q || (u_gold.rec_q == u_gate.rec_q));

        // bounds queue and as-of hold
        assert (u_gold.u_next_fifo.g_flops.level_q == u_gate.u_next_fifo.g_flops.level_q);
        for (int i = 0; i < 4; i++) begin
          if (i < u_gold.u_next_fifo.g_flops.level_q) begin
            assert (u_gold.u_next_fifo.g_flops.mem_q[u_gold.u_next_fifo.g_flops.read_index_q + 2'(i)] ==
                    u_gate.u_next_fifo.g_flops.mem_q[u_gate.u_next_fifo.g_flops.read_index_q + 2'(i)]);
          end
        end
        if (u_gold.open_q) begin
          assert (u_gold.hold_age_q == u_gate.hold_age_q);
        end
        if (u_gold.open_q && u_gold.phase_b_q) begin
          assert (u_gold.hold_age_q == '0 || u_gold.hold_sum_q == u_gate.hold_sum_q);
          assert (u_gold.hold_age_q != 2'd2 || u_gold.hold_end_q == u_gate.hold_end_q);
        end
      end

      // a second record is pending only while its word is held
      assert (!u_gold.second_q || u_gold.f_valid_q);
      assert (!u_gate.second_q || u_gate.f_valid_q);

      // bounds queue pointers
      assert (u_gold.u_next_fifo.g_flops.level_q <= 3'd4);
      assert (u_gold.u_next_fifo.g_flops.write_index_q ==
              u_gold.u_next_fifo.g_flops.read_index_q + 2'(u_gold.u_next_fifo.g_flops.level_q));
      assert (u_gate.u_next_fifo.g_flops.level_q <= 3'd4);
      assert (u_gate.u_next_fifo.g_flops.write_index_q ==
              u_gate.u_next_fifo.g_flops.read_index_q + 2'(u_gate.u_next_fifo.g_flops.level_q));

      // job copies hold the job while the lane has work of it, compared with job_q, which in a
      // job start cycle is still the job that ends
      if (u_gold.f_valid_q || u_gold.open_q || u_gold.next_valid || block_take_i) begin
        assert (u_gold.phase_b_q == job_q.join_phase_b && u_gold.limit_q == job_q.asof_limit);
      end
      if (u_gate.f_valid_q || u_gate.open_q || u_gate.next_valid || block_take_i) begin
        assert (u_gate.phase_b_q == job_q.join_phase_b && u_gate.limit_q == job_q.asof_limit);
      end

      cover (abort_q && !job_start_i && gate_valid && !gold_valid);
      cover (abort_q && !job_start_i && u_gate.open_q && !u_gold.open_q);
      cover (!flush && gold_valid && u_gold.second_q);
      cover (!flush && gold_valid && gold_rec.kind == RecordInterval && gold_rec.at_last &&
             u_gold.phase_b_q && gold_rec.end_time != u_gold.open_stop_q);
    end
  end

endmodule
