  // mutant next-state of the reach flag, kept beside the real one
  logic reach_or_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_or_q <= 1'b0;
    end else begin
      reach_or_q <= last_past || edge_first;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // the flag is read only in the bucket state before a step, and there both agree
      assert (!(piece_state_q == PieceBucket && !stepped_q) || (reach_or_q == reach_edge_q));

      // walk invariants
      assert (piece_state_q == PieceIdle || d_valid_q);
      assert (!(piece_state_q inside {PieceRate, PieceRateWait, PieceRateSet}) ||
              (last_past && edge_first));
      assert (!(piece_state_q == PieceBucket && !stepped_q) ||
              (reach_edge_q && last_past && edge_first));
      assert (!(piece_state_q == PieceBucket && stepped_q) ||
              (reach_next_q == (last_past && edge_first)));

      // the guarded read is reachable, with the mutant flag held and with it stepped
      cover (piece_state_q == PieceBucket && !stepped_q && reach_edge_q);
      cover (piece_state_q == PieceBucket && stepped_q && out_free);
    end
  end

