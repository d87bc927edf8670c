module fv_pattern
  import mcs_pkg::*;
#(
  parameter int unsigned Watches = 1,
  localparam int unsigned CountWidth = 6
) (
  input logic                                clk_i,
  input logic                                restart_i,
  input logic                                pattern_i,
  input logic               [           3:0] hold_min_i,
  input logic               [           3:0] recovery_wait_i,
  input logic                                wait_forever_i,
  input logic                                offer_i,
  input pattern_item_kind_e                  kind_i,
  input logic                                flagged_i,
  input logic                                recovery_i,
  input logic               [           3:0] start_i,
  input logic               [           3:0] end_i,
  input logic               [           1:0] count_i,
  input logic                                first_block_i,
  input logic                                last_block_i,
  input logic                                ready_rewound_i,
  input logic                                ready_reference_i,
  input logic               [CountWidth-1:0] watch_i
);

  localparam int unsigned Units = 2;
  localparam int unsigned Rewound = 0;
  localparam int unsigned Reference = 1;

  typedef logic [CountWidth-1:0] count_t;

  // grammar of the merge's stream, as the rewound unit sees it
  typedef enum logic [2:0] {
    PhaseOutside,
    PhaseBlock,
    PhaseFlagged,
    PhaseOwed,
    PhaseClosed
  } phase_e;

  function automatic logic legal(input phase_e phase, input pattern_item_kind_e kind,
                                 input logic flagged);
    unique case (phase)
      PhaseOutside: return kind != ItemRewind && (!flagged || kind == ItemStart);
      PhaseBlock: return !flagged && (kind == ItemInterval || kind == ItemCommit);
      PhaseFlagged: return flagged && (kind == ItemInterval || kind == ItemRewind);
      PhaseOwed: return !flagged && (kind == ItemInterval || kind == ItemCommit);
      default: return !flagged && kind == ItemCommit;
    endcase
  endfunction

  function automatic phase_e step(input phase_e phase, input pattern_item_kind_e kind,
                                  input logic flagged);
    unique case (kind)
      ItemStart: return flagged ? PhaseFlagged : PhaseBlock;
      ItemRewind: return PhaseOwed;
      ItemCommit: return PhaseOutside;
      default: return (phase == PhaseOutside || phase == PhaseOwed) ? PhaseClosed : phase;
    endcase
  endfunction

  // reset, then a job at once and later ones whenever both units are idle
  logic rst_n = 1'b0;
  logic started_q = 1'b0;
  logic job_start;
  logic idle;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
    started_q <= rst_n;
  end

  assign job_start = rst_n && (!started_q || (restart_i && idle));

  // job fields, held from one job start to the next
  logic pattern_q;
  logic [TimeWidth-1:0] hold_min_q;
  logic [TimeWidth-1:0] recovery_wait_q;
  count_t watch_q;
  job_t job;

  always_ff @(posedge clk_i) begin
    if (job_start) begin
      pattern_q <= pattern_i;
      hold_min_q <= TimeWidth'(hold_min_i);
      recovery_wait_q <= wait_forever_i ? '1 : TimeWidth'(recovery_wait_i);
    end
    if (!rst_n) begin
      watch_q <= watch_i;
    end
  end

  always_comb begin
    job = '0;
    job.job_id = 16'h5a;
    job.pattern_job = job_start ? pattern_i : pattern_q;
    job.hold_min = job_start ? TimeWidth'(hold_min_i) : hold_min_q;
    job.recovery_wait = job_start ? (wait_forever_i ? '1 : TimeWidth'(recovery_wait_i)) :
        recovery_wait_q;
  end

  // one item at a time, to both units or to the rewound unit alone
  phase_e phase_q;
  pattern_item_t offered;
  logic offered_flagged;
  logic offered_legal;
  pattern_item_t item_q;
  logic flagged_q;
  logic [Units-1:0] pending_q;
  logic [Units-1:0] item_ready;
  logic [Units-1:0] take;
  logic free;
  logic load;

  always_comb begin
    offered = '0;
    offered.kind = kind_i;
    offered.recovery = recovery_i;
    offered.record.start_time = TimeWidth'(start_i);
    offered.record.end_time = TimeWidth'(end_i);
    offered.record.count = 32'(count_i);
    offered.record.first_block = 32'(first_block_i);
    offered.record.last_block = 32'(last_block_i);
    offered.record.job_id = job.job_id;
  end

  assign offered_flagged = (phase_q == PhaseFlagged) ||
      (phase_q == PhaseOutside && kind_i == ItemStart && flagged_i);
  assign offered_legal = legal(
    phase_q, kind_i, offered_flagged
  ) && (kind_i != ItemInterval || end_i > start_i);
  assign take = pending_q & item_ready;
  assign free = (pending_q & ~take) == '0;
  assign load = started_q && !job_start && free && offer_i && offered_legal;

  always_ff @(posedge clk_i) begin
    if (!rst_n || job_start) begin
      phase_q   <= PhaseOutside;
      pending_q <= '0;
      flagged_q <= 1'b0;
    end else if (load) begin
      pending_q <= {!offered_flagged, 1'b1};
      phase_q   <= step(phase_q, kind_i, offered_flagged);
      flagged_q <= offered_flagged;
    end else begin
      pending_q <= pending_q & ~take;
    end
    if (load) begin
      item_q <= offered;
    end
  end

  // the unit that sees the flagged blocks, and the one that never does
  logic [Units-1:0] res_valid;
  result_record_t res[Units];
  logic [Units-1:0] res_ready;
  logic [Units-1:0] res_commit;
  logic [Units-1:0] res_rewind;
  logic [Units-1:0] finish_done;

`ifdef FV_STALL
  assign res_ready = {ready_reference_i, ready_rewound_i};
`else
  assign res_ready = '1;
`endif

  mcs_pattern u_rewound (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .job_i        (job),
    .job_start_i  (job_start),
    .item_valid_i (pending_q[Rewound]),
    .item_i       (item_q),
    .item_ready_o (item_ready[Rewound]),
    .res_valid_o  (res_valid[Rewound]),
    .res_o        (res[Rewound]),
    .res_ready_i  (res_ready[Rewound]),
    .res_commit_o (res_commit[Rewound]),
    .res_rewind_o (res_rewind[Rewound]),
    .finish_done_i(1'b1),
    .finish_done_o(finish_done[Rewound])
  );

  mcs_pattern u_reference (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .job_i        (job),
    .job_start_i  (job_start),
    .item_valid_i (pending_q[Reference]),
    .item_i       (item_q),
    .item_ready_o (item_ready[Reference]),
    .res_valid_o  (res_valid[Reference]),
    .res_o        (res[Reference]),
    .res_ready_i  (res_ready[Reference]),
    .res_commit_o (res_commit[Reference]),
    .res_rewind_o (res_rewind[Reference]),
    .finish_done_i(1'b1),
    .finish_done_o(finish_done[Reference])
  );

  assign idle = pending_q == '0 && phase_q == PhaseOutside && (&finish_done);

  // write dma stand-ins, a rewind erases every record since the last commit
  count_t spec_q[Units];
  count_t committed_q[Units];
  count_t commits_q[Units];
  logic [Units-1:0] written;

  assign written = res_valid & res_ready;

  always_ff @(posedge clk_i) begin
    for (int unsigned unit = 0; unit < Units; unit++) begin
      if (!rst_n || job_start) begin
        spec_q[unit] <= '0;
        committed_q[unit] <= '0;
        commits_q[unit] <= '0;
      end else if (written[unit]) begin
        spec_q[unit] <= spec_q[unit] + 1'b1;
      end else if (res_commit[unit]) begin
        committed_q[unit] <= spec_q[unit];
        commits_q[unit]   <= commits_q[unit] + 1'b1;
      end else if (res_rewind[unit]) begin
        spec_q[unit] <= committed_q[unit];
      end
    end
  end

  // watched ring slot: the last record written there before a commit covers it, and the
  // committed length after the commit of the same number
  count_t watch_index[Watches];
  result_record_t watched_q[Units][Watches];
  logic watch_done_q[Units][Watches];
  count_t length_q[Units][Watches];
  logic length_seen_q[Units][Watches];

  for (genvar watch = 0; watch < Watches; watch++) begin : g_watch
    assign watch_index[watch] = (Watches == 1) ? watch_q : CountWidth'(watch);
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned unit = 0; unit < Units; unit++) begin
      for (int unsigned watch = 0; watch < Watches; watch++) begin
        if (!rst_n || job_start) begin
          watch_done_q[unit][watch]  <= 1'b0;
          length_seen_q[unit][watch] <= 1'b0;
        end else begin
          if (written[unit] && spec_q[unit] == watch_index[watch] && !watch_done_q[unit][watch]) begin
            watched_q[unit][watch] <= res[unit];
          end
          if (res_commit[unit] && spec_q[unit] > watch_index[watch]) begin
            watch_done_q[unit][watch] <= 1'b1;
          end
          if (res_commit[unit] && commits_q[unit] == watch_index[watch] && !length_seen_q[unit][watch]) begin
            length_seen_q[unit][watch] <= 1'b1;
            length_q[unit][watch] <= spec_q[unit];
          end
        end
      end
    end
  end

  // the committed record sequences of the two units agree
  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      for (int unsigned watch = 0; watch < Watches; watch++) begin
        if (watch_done_q[Rewound][watch] && watch_done_q[Reference][watch]) begin
          assert (watched_q[Rewound][watch] == watched_q[Reference][watch]);
        end
        if (length_seen_q[Rewound][watch] && length_seen_q[Reference][watch]) begin
          assert (length_q[Rewound][watch] == length_q[Reference][watch]);
        end
      end
    end
  end

  for (genvar watch = 0; watch < Watches; watch++) begin : g_check
    committed_record_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_n || !started_q)
      watch_done_q[Rewound][watch] && watch_done_q[Reference][watch] |->
        watched_q[Rewound][watch] == watched_q[Reference][watch]);

    committed_length_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_n || !started_q)
      length_seen_q[Rewound][watch] && length_seen_q[Reference][watch] |->
        length_q[Rewound][watch] == length_q[Reference][watch]);
  end

  // jobs of fewer than 63 records and 63 commits, so the counts never wrap
  always @(posedge clk_i) begin
    if (rst_n) begin
      assume (spec_q[Rewound] != '1 && spec_q[Reference] != '1);
      assume (commits_q[Rewound] != '1 && commits_q[Reference] != '1);
    end
  end

`ifndef FV_STALL
  // induction strengthening with both write dmas ready: the units run in step, the
  // reference unit sees a bubble where the other takes a flagged item, and the rewound
  // unit's copy stands for the reference unit's waiting hold while a flagged block is open
  logic length_flagged_q;
  logic deadline_flagged_q;
  logic match_flagged_q;
  logic out_flagged_q;
  phase_e phase_out_q;
  phase_e phase_before_out_q;
  logic processed;
  pattern_item_kind_e processed_kind;
  logic processed_flagged;
  phase_e dma_phase;
  phase_e phase_ahead;

  assign processed = pattern_q ? u_rewound.match_valid_q : take[Rewound];
  assign processed_kind = pattern_q ? u_rewound.match_item_q.kind : item_q.kind;
  assign processed_flagged = pattern_q ? match_flagged_q : flagged_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || job_start) begin
      phase_out_q <= PhaseOutside;
      phase_before_out_q <= PhaseOutside;
      out_flagged_q <= 1'b0;
    end else begin
      phase_before_out_q <= phase_out_q;
      out_flagged_q <= processed && processed_flagged;
      if (processed) begin
        phase_out_q <= step(phase_out_q, processed_kind, processed_flagged);
      end
    end
    length_flagged_q <= flagged_q;
    deadline_flagged_q <= length_flagged_q;
    match_flagged_q <= deadline_flagged_q;
  end

  assign dma_phase = u_rewound.out_valid_q ? phase_before_out_q : phase_out_q;

  // the phase after every item in flight, from the last one processed to the one offered,
  // and whether each item was legal where it stands
  logic in_flight_legal;

  always_comb begin
    phase_ahead = phase_out_q;
    in_flight_legal = 1'b1;
    if (pattern_q && u_rewound.match_valid_q) begin
      in_flight_legal &= legal(phase_ahead, u_rewound.match_item_q.kind, match_flagged_q);
      phase_ahead = step(phase_ahead, u_rewound.match_item_q.kind, match_flagged_q);
    end
    if (pattern_q && u_rewound.deadline_valid_q) begin
      in_flight_legal &= legal(phase_ahead, u_rewound.deadline_item_q.kind, deadline_flagged_q);
      phase_ahead = step(phase_ahead, u_rewound.deadline_item_q.kind, deadline_flagged_q);
    end
    if (pattern_q && u_rewound.length_valid_q) begin
      in_flight_legal &= legal(phase_ahead, u_rewound.length_item_q.kind, length_flagged_q);
      phase_ahead = step(phase_ahead, u_rewound.length_item_q.kind, length_flagged_q);
    end
    if (pending_q[Rewound]) begin
      in_flight_legal &= legal(phase_ahead, item_q.kind, flagged_q);
      phase_ahead = step(phase_ahead, item_q.kind, flagged_q);
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      // items offered and in flight follow the grammar
      assert (pending_q[Reference] == (pending_q[Rewound] && !flagged_q));
      assert (phase_ahead == phase_q);
      assert (in_flight_legal);
      assert (pattern_q || (!u_rewound.length_valid_q && !u_rewound.deadline_valid_q &&
                            !u_rewound.match_valid_q && !u_reference.length_valid_q &&
                            !u_reference.deadline_valid_q && !u_reference.match_valid_q));

      // stage contents agree, and a stage of the reference unit is empty exactly where the
      // other holds a flagged item
      if (u_rewound.length_valid_q) begin
        assert (u_rewound.length_item_q == u_reference.length_item_q);
      end
      if (u_rewound.deadline_valid_q) begin
        assert (u_rewound.deadline_item_q == u_reference.deadline_item_q);
        assert (u_rewound.deadline_long_q == u_reference.deadline_long_q);
      end
      if (u_rewound.match_valid_q) begin
        assert (u_rewound.match_item_q == u_reference.match_item_q);
        assert (u_rewound.match_long_q == u_reference.match_long_q);
        assert (u_rewound.match_deadline_q == u_reference.match_deadline_q);
      end
      assert (u_reference.length_valid_q == (u_rewound.length_valid_q && !length_flagged_q));
      assert (u_reference.deadline_valid_q == (u_rewound.deadline_valid_q && !deadline_flagged_q));
      assert (u_reference.match_valid_q == (u_rewound.match_valid_q && !match_flagged_q));

      // waiting hold, or its copy inside a flagged block
      if (pattern_q && phase_out_q == PhaseFlagged) begin
        assert (u_rewound.copy_q == u_reference.wait_q && u_rewound.copy_valid_q);
      end else if (pattern_q) begin
        assert (u_rewound.wait_q == u_reference.wait_q);
      end

      // output registers
      if (out_flagged_q) begin
        assert (!u_reference.out_valid_q);
        assert (!res_commit[Rewound]);
      end else begin
        assert (res_valid[Rewound] == res_valid[Reference]);
        assert (res_commit[Rewound] == res_commit[Reference]);
        assert (res_rewind[Rewound] == res_rewind[Reference]);
        assert (!res_valid[Rewound] || res[Rewound] == res[Reference]);
      end

      // the stand-ins
      assert (committed_q[Rewound] == committed_q[Reference]);
      assert (commits_q[Rewound] == commits_q[Reference]);
      assert (spec_q[Rewound] >= committed_q[Rewound]);
      assert (spec_q[Reference] >= committed_q[Reference]);
      if (dma_phase == PhaseFlagged) begin
        assert (spec_q[Reference] == committed_q[Reference]);
      end else begin
        assert (spec_q[Rewound] == spec_q[Reference]);
      end
      if (dma_phase == PhaseOutside) begin
        assert (spec_q[Rewound] == committed_q[Rewound]);
      end
      for (int unsigned watch = 0; watch < Watches; watch++) begin
        assert (watch_done_q[Rewound][watch] == watch_done_q[Reference][watch]);
        assert (!watch_done_q[Reference][watch] || watch_index[watch] < committed_q[Reference]);
        assert (length_seen_q[Rewound][watch] == length_seen_q[Reference][watch]);
        assert (!length_seen_q[Reference][watch] ||
                length_q[Rewound][watch] == length_q[Reference][watch]);
        if (watch_done_q[Reference][watch] || watch_index[watch] < spec_q[Reference]) begin
          assert (watched_q[Rewound][watch] == watched_q[Reference][watch]);
        end
      end
    end
  end
`endif

`ifdef FV_COVER
  // a rewind that erases a record, and a commit after a rewind that covers a new record
  logic rewound_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || job_start) begin
      rewound_q <= 1'b0;
    end else if (res_rewind[Rewound]) begin
      rewound_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && started_q) begin
      cover (!pattern_q && res_rewind[Rewound] && spec_q[Rewound] != committed_q[Rewound]);
      cover (pattern_q && res_rewind[Rewound] && spec_q[Rewound] != committed_q[Rewound]);
      cover (pattern_q && rewound_q && res_commit[Rewound] && spec_q[Rewound] != committed_q[Rewound]);
      cover (pattern_q && rewound_q && watch_done_q[Rewound][0] && watch_done_q[Reference][0] &&
             watched_q[Rewound][0].flags[EpisodeFlagEpisode]);
    end
  end
`endif

endmodule

`ifdef FV_SIM
module fv_pattern_sim;
  import mcs_pkg::*;

  localparam int unsigned Watches = 62;
  localparam int unsigned Limit = 48;

  logic clk = 1'b0;
  logic restart;
  logic pattern;
  logic [3:0] hold_min;
  logic [3:0] recovery_wait;
  logic wait_forever;
  logic offer;
  pattern_item_kind_e kind;
  logic flagged;
  logic recovery;
  logic [3:0] start_time;
  logic [3:0] end_time;
  logic [1:0] count;
  logic first_block;
  logic last_block;
  logic ready_rewound;
  logic ready_reference;
  logic stalls;

  fv_pattern #(
    .Watches(Watches)
  ) u_check (
    .clk_i            (clk),
    .restart_i        (restart),
    .pattern_i        (pattern),
    .hold_min_i       (hold_min),
    .recovery_wait_i  (recovery_wait),
    .wait_forever_i   (wait_forever),
    .offer_i          (offer),
    .kind_i           (kind),
    .flagged_i        (flagged),
    .recovery_i       (recovery),
    .start_i          (start_time),
    .end_i            (end_time),
    .count_i          (count),
    .first_block_i    (first_block),
    .last_block_i     (last_block),
    .ready_rewound_i  (ready_rewound),
    .ready_reference_i(ready_reference),
    .watch_i          ('0)
  );

  always #5 clk = !clk;

  logic ending;
  logic full;

  assign full = ending || u_check.spec_q[0] >= Limit || u_check.spec_q[1] >= Limit ||
      u_check.commits_q[0] >= Limit || u_check.commits_q[1] >= Limit;

  // the next item leans toward what the phase allows, and toward the end of the job once it ends
  logic outside;
  logic flagged_block;
  logic block_open;

  assign outside = u_check.phase_q == u_check.PhaseOutside;
  assign flagged_block = u_check.phase_q == u_check.PhaseFlagged;
  assign block_open = u_check.phase_q == u_check.PhaseBlock;

  function automatic pattern_item_kind_e pick();
    int unsigned roll = $urandom_range(99);
    if (outside) begin
      return full ? ItemCommit : (roll < 45 ? ItemStart : (roll < 75 ? ItemInterval : ItemCommit));
    end
    if (flagged_block) return (full || roll < 35) ? ItemRewind : ItemInterval;
    if (block_open) return (full || roll < 30) ? ItemCommit : ItemInterval;
    return (full || roll < 50) ? ItemCommit : ItemInterval;
  endfunction

  int unsigned cycles;
  int unsigned jobs;
  int unsigned records_compared;
  int unsigned lengths_compared;
  int unsigned rewinds;
  int unsigned episodes;

  always @(posedge clk) begin
    int unsigned records;
    int unsigned lengths;
    records = 0;
    lengths = 0;
    for (int unsigned watch = 0; watch < Watches; watch++) begin
      records += (u_check.watch_done_q[0][watch] && u_check.watch_done_q[1][watch]) ? 1 : 0;
      lengths += (u_check.length_seen_q[0][watch] && u_check.length_seen_q[1][watch]) ? 1 : 0;
    end
    if (u_check.job_start && u_check.started_q) begin
      jobs <= jobs + 1;
      records_compared <= records_compared + records;
      lengths_compared <= lengths_compared + lengths;
    end
    rewinds  <= rewinds + (u_check.res_rewind[0] ? 1 : 0);
    episodes <= episodes + (u_check.written[0] && u_check.pattern_q ? 1 : 0);
  end

  initial begin
    int unsigned seed;
    int unsigned total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", total)) total = 200000;
    void'($urandom(seed));
    jobs = 0;
    records_compared = 0;
    lengths_compared = 0;
    rewinds = 0;
    episodes = 0;
    stalls = 1'b1;
    ending = 1'b0;
    for (cycles = 0; cycles < total; cycles++) begin
      @(negedge clk);
      if (u_check.job_start) ending = 1'b0;
      else if ($urandom_range(299) == 0) ending = 1'b1;
      restart = full;
      pattern = $urandom_range(3) != 0;
      hold_min = 4'($urandom_range(15));
      recovery_wait = 4'($urandom_range(15));
      wait_forever = $urandom_range(4) == 0;
      if (u_check.job_start) stalls = $urandom_range(4) != 0;
      offer = $urandom_range(3) != 0 && !(full && outside);
      kind = pick();
      flagged = $urandom_range(2) == 0;
      recovery = $urandom_range(1) == 0;
      start_time = 4'($urandom_range(14));
      end_time = 4'($urandom_range(15, 32'(start_time) + 1));
      count = 2'($urandom_range(3));
      first_block = 1'($urandom_range(1));
      last_block = 1'($urandom_range(1));
      ready_rewound = !stalls || $urandom_range(2) != 0;
      ready_reference = !stalls || $urandom_range(2) != 0;
    end
    // each job's watched slots are counted at the next job start, so end with one
    $display("fv_pattern_sim: seed %0d, %0d cycles, %0d jobs, %0d rewinds", seed, cycles, jobs,
             rewinds);
    $display("fv_pattern_sim: %0d records and %0d lengths compared, %0d records of pattern jobs",
             records_compared, lengths_compared, episodes);
    $finish;
  end

endmodule
`endif

