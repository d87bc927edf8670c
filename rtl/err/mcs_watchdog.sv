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
  input  logic                       block_start_i,
  input  logic [PayloadPosWidth-1:0] block_number_i,
  output logic                       timeout_o,
  output logic [PayloadPosWidth-1:0] timeout_number_o
);

  logic [31:0] count_q;
  logic [31:0] limit_q;
  logic enabled_q;
  logic clear_q;
  logic block_start_q;
  logic [PayloadPosWidth-1:0] block_number_q;
  logic waiting_q;
  logic stopped_q;
  logic timeout_q;
  logic [PayloadPosWidth-1:0] number_q;
  logic expired;

  // every input is registered so that a late lane signal never starts the counter's carry chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      enabled_q <= 1'b0;
      clear_q <= 1'b0;
      block_start_q <= 1'b0;
      block_number_q <= '0;
      waiting_q <= 1'b0;
    end else begin
      limit_q <= limit_i;
      enabled_q <= (limit_i != '0);
      clear_q <= clear_i;
      block_start_q <= block_start_i;
      block_number_q <= block_number_i;
      waiting_q <= busy_i && starved_i && mem_wait_i;
    end
  end

  // a limit lowered below the count expires at once
  assign expired = enabled_q && (count_q >= limit_q);

  // any cycle not spent waiting on an issued read restarts the count, so only one
  // unbroken wait is measured and the waits of a long block's many reads never add up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      stopped_q <= 1'b0;
      timeout_q <= 1'b0;
      number_q  <= '0;
    end else begin
      timeout_q <= 1'b0;
      if (clear_q || block_start_q) begin
        count_q   <= '0;
        stopped_q <= 1'b0;
        number_q  <= block_number_q;
      end else if (!stopped_q) begin
        if (expired) begin
          stopped_q <= 1'b1;
          timeout_q <= 1'b1;
        end else if (waiting_q) begin
          count_q <= count_q + 32'd1;
        end else begin
          count_q <= '0;
        end
      end
    end
  end

  assign timeout_o = timeout_q;
  assign timeout_number_o = number_q;

  // one pulse per block, and none while disabled
  one_timeout_per_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_o |-> stopped_q);

  never_expires_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enabled_q |-> !expired);

  restarts_after_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !waiting_q && !stopped_q && !expired |=> count_q == '0);

endmodule
