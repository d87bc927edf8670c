module mcs_watchdog (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        clear_i,
  input  logic [31:0] limit_i,
  input  logic        busy_i,
  input  logic        stall_i,
  input  logic        progress_i,
  output logic        timeout_o
);

  logic [31:0] idle_q;
  logic timeout_q;
  logic expired;
  logic enabled_q;
  logic [31:0] limit_q;
  logic [31:0] last_count_q;
  logic clear_q;
  logic busy_q;
  logic stall_q;
  logic progress_q;

  // every input is registered so that a late lane signal never starts the counter's carry chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      enabled_q <= 1'b0;
      last_count_q <= '0;
      clear_q <= 1'b0;
      busy_q <= 1'b0;
      stall_q <= 1'b0;
      progress_q <= 1'b0;
    end else begin
      limit_q <= limit_i;
      enabled_q <= (limit_q != '0);
      last_count_q <= limit_q - 32'd1;
      clear_q <= clear_i;
      busy_q <= busy_i;
      stall_q <= stall_i;
      progress_q <= progress_i;
    end
  end

  assign expired = enabled_q && (idle_q >= last_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
      timeout_q <= 1'b0;
    end else begin
      timeout_q <= 1'b0;
      if (clear_q || !busy_q || progress_q) begin
        idle_q <= '0;
      end else if (!stall_q) begin
        if (expired) begin
          idle_q <= '0;
          timeout_q <= 1'b1;
        end else begin
          idle_q <= idle_q + 32'd1;
        end
      end
    end
  end

  assign timeout_o = timeout_q;

  // counter checks
  restarts_after_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_o |-> idle_q == '0);

  never_counts_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) limit_i == '0 |-> !expired);

endmodule
