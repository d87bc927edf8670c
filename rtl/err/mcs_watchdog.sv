module mcs_watchdog
  import mcs_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       clear_i,
  input  logic [               31:0] limit_i,
  input  logic                       busy_i,
  input  logic                       starved_i,
  input  logic                       mem_wait_i,
  input  logic                       window_wait_i,
  input  logic [PayloadPosWidth-1:0] window_number_i,
  input  logic                       block_start_i,
  input  logic [PayloadPosWidth-1:0] block_number_i,
  output logic                       timeout_o,
  output logic [PayloadPosWidth-1:0] timeout_number_o
);

  typedef logic [PayloadPosWidth-1:0] number_t;

  logic [31:0] limit_q;
  logic enabled_q;
  logic clear_q;
  logic block_start_q;
  number_t block_number_q;
  logic waiting_q;
  logic window_q;
  number_t window_number_q;

  // decoding block
  logic [31:0] count_q;
  number_t number_q;
  logic stopped_q;
  logic decode_wait;
  logic expired;
  logic fire;

  // earlier block in a window wait
  logic [31:0] early_count_q;
  number_t early_number_q;
  logic early_stopped_q;
  logic early_wait;
  logic handover;
  logic [31:0] from_count;
  number_t from_number;
  logic from_stopped;
  logic same_block;
  logic early_expired;
  logic early_fire;

  logic timeout_q;
  number_t timeout_number_q;
  logic pending_q;
  number_t pending_number_q;

  // every input is registered so that a late lane signal never starts the counter's carry chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      enabled_q <= 1'b0;
      clear_q <= 1'b0;
      block_start_q <= 1'b0;
      block_number_q <= '0;
      waiting_q <= 1'b0;
      window_q <= 1'b0;
      window_number_q <= '0;
    end else begin
      limit_q <= limit_i;
      enabled_q <= (limit_i != '0);
      clear_q <= clear_i;
      block_start_q <= block_start_i;
      block_number_q <= block_number_i;
      waiting_q <= busy_i && starved_i && mem_wait_i;
      window_q <= window_wait_i;
      window_number_q <= window_number_i;
    end
  end

  // A window wait counts for the decoding block when it names that block, and otherwise for
  // the earlier block it names. At a block start the old block is no longer decoding, so a
  // window wait that names it moves to the early count with the count it had reached.
  assign decode_wait = waiting_q || (window_q && (window_number_q == number_q));
  assign early_wait = window_q && (block_start_q || (window_number_q != number_q));
  assign handover = block_start_q && window_q && (window_number_q == number_q);

  // a limit lowered below a count expires at once
  assign expired = enabled_q && (count_q >= limit_q);
  assign fire = !clear_q && !block_start_q && !stopped_q && expired;

  // any cycle not spent waiting on an issued read restarts the count, so only one
  // unbroken wait is measured and the waits of a long block's many reads never add up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      stopped_q <= 1'b0;
      number_q  <= '0;
    end else begin
      if (clear_q || block_start_q) begin
        count_q   <= '0;
        stopped_q <= 1'b0;
        number_q  <= block_number_q;
      end else if (!stopped_q) begin
        if (expired) begin
          stopped_q <= 1'b1;
        end else if (decode_wait) begin
          count_q <= count_q + 32'd1;
        end else begin
          count_q <= '0;
        end
      end
    end
  end

  // early count, taken over from the decoding block at a handover
  assign from_count = handover ? count_q : early_count_q;
  assign from_number = handover ? number_q : early_number_q;
  assign from_stopped = handover ? stopped_q : early_stopped_q;
  assign same_block = (window_number_q == from_number);
  assign early_expired = enabled_q && (from_count >= limit_q);
  assign early_fire = !clear_q && !from_stopped && early_expired;

  // The stop of a block stays with its number through breaks in its wait, so a block that
  // waits again after a timeout is not timed out twice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_count_q   <= '0;
      early_number_q  <= '0;
      early_stopped_q <= 1'b0;
    end else if (clear_q) begin
      early_count_q   <= '0;
      early_number_q  <= '0;
      early_stopped_q <= 1'b0;
    end else if (early_wait && !same_block) begin
      early_count_q   <= 32'd1;
      early_number_q  <= window_number_q;
      early_stopped_q <= 1'b0;
    end else begin
      early_number_q  <= from_number;
      early_stopped_q <= from_stopped || early_expired;
      if (!early_wait) begin
        early_count_q <= '0;
      end else if (!from_stopped && !early_expired) begin
        early_count_q <= from_count + 32'd1;
      end else begin
        early_count_q <= from_count;
      end
    end
  end

  // one pulse out per cycle, the decoding block's first and an early timeout a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= 1'b0;
      timeout_number_q <= '0;
      pending_q <= 1'b0;
      pending_number_q <= '0;
    end else if (clear_q) begin
      timeout_q <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      // a block that reaches the limit as the next job starts is gone, so its timeout is dropped
      timeout_q <= (fire || early_fire || pending_q) && !clear_i;
      if (fire) begin
        timeout_number_q <= number_q;
      end else if (pending_q) begin
        timeout_number_q <= pending_number_q;
      end else if (early_fire) begin
        timeout_number_q <= from_number;
      end
      pending_q <= early_fire && (fire || pending_q);
      if (early_fire) begin
        pending_number_q <= from_number;
      end
    end
  end

  assign timeout_o = timeout_q;
  assign timeout_number_o = timeout_number_q;

  // one pulse per block, and none while disabled
  decode_fires_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |=> stopped_q);

  early_fires_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_fire |=> early_stopped_q);

  never_expires_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enabled_q |-> !expired && !early_expired);

  // a block is counted in one place only
  early_block_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_q)
    early_count_q != '0 && !block_start_q |-> early_number_q != number_q);

  handover_keeps_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_q)
    handover && stopped_q |=> early_stopped_q && early_number_q == $past(
    number_q
  ));

  restarts_after_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !decode_wait && !stopped_q && !expired && !block_start_q |=> count_q == '0);

  early_restarts_after_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !early_wait |=> early_count_q == '0);

  pending_waits_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> !early_fire);

endmodule
