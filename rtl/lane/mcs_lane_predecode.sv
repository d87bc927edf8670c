module mcs_lane_predecode
  import mcs_pkg::*;
  import mcs_lane_pkg::*;
(
  input logic value_int_i,
  input logic [SpanBytes-1:0][7:0] span_i,
  output position_t [LineBytes-1:0] position_o
);

  // every index a four-bit length can form, though only LineBytes + 6 are reachable
  localparam int unsigned ExtentPositions = LineBytes + 16;

  logic [ExtentPositions+StepMaxBytes-1:0][7:0] padded;
  extent_t [ExtentPositions-1:0] delta_extent;
  extent_t [ExtentPositions-1:0] count_extent;
  extent_t [LineBytes:0] step_extent;

  assign padded = {((ExtentPositions + StepMaxBytes - SpanBytes) * 8)'(0), span_i};

  // varint extents at every position
  always_comb begin
    for (int unsigned j = 0; j < ExtentPositions; j++) begin
      delta_extent[j] = varint_extent(padded[j+:StepMaxBytes], DeltaMaxBytes, DeltaLastMax);
      count_extent[j] = varint_extent(padded[j+:StepMaxBytes], CountMaxBytes, CountLastMax);
    end
    for (int unsigned j = 0; j <= LineBytes; j++) begin
      step_extent[j] = varint_extent(padded[j+:StepMaxBytes], StepMaxBytes, StepLastMax);
    end
  end

  // segment length if a tag sits here, and delta lengths if a literal value does
  always_comb begin
    for (int unsigned i = 0; i < LineBytes; i++) begin
      extent_t run_delta;
      extent_t run_count;
      extent_t second;
      logic [3:0] delta_end;
      logic [3:0] run_length;
      logic run_bad;

      run_delta = delta_extent[i+1];
      delta_end = 4'(1) + run_delta.length;
      run_count = count_extent[i+32'(delta_end)];

      // a run and a linear segment share their shape
      if (run_delta.bad) begin
        run_length = delta_end;
        run_bad = 1'b1;
      end else begin
        run_length = delta_end + run_count.length;
        run_bad = run_count.bad;
      end

      position_o[i].tag_bad = 1'b0;
      unique case (span_i[i])
        TagRun: begin
          position_o[i].tag_kind = KindRun;
          position_o[i].tag_length = run_length;
          position_o[i].tag_bad = run_bad;
        end
        TagLinear: begin
          if (value_int_i) begin
            position_o[i].tag_kind   = KindLinear;
            position_o[i].tag_length = run_length;
            position_o[i].tag_bad    = run_bad;
          end else begin
            position_o[i].tag_kind   = KindUnknown;
            position_o[i].tag_length = 4'd1;
          end
        end
        TagLiteral: begin
          position_o[i].tag_kind = KindLiteral;
          position_o[i].tag_length = 4'(1) + count_extent[i+1].length;
          position_o[i].tag_bad = count_extent[i+1].bad;
        end
        TagStep: begin
          position_o[i].tag_kind = KindStep;
          position_o[i].tag_length = 4'(1) + step_extent[i+1].length;
          position_o[i].tag_bad = step_extent[i+1].bad;
        end
        TagQuality: begin
          position_o[i].tag_kind   = KindQuality;
          position_o[i].tag_length = 4'd2;
        end
        TagXor: begin
          if (value_int_i) begin
            position_o[i].tag_kind   = KindUnknown;
            position_o[i].tag_length = 4'd1;
          end else begin
            position_o[i].tag_kind   = KindXor;
            position_o[i].tag_length = 4'(1) + count_extent[i+1].length;
            position_o[i].tag_bad    = count_extent[i+1].bad;
          end
        end
        TagEnd: begin
          position_o[i].tag_kind   = KindEnd;
          position_o[i].tag_length = 4'd1;
        end
        default: begin
          position_o[i].tag_kind   = KindUnknown;
          position_o[i].tag_length = 4'd1;
        end
      endcase

      position_o[i].delta_length = 3'(delta_extent[i].length);
      position_o[i].delta_bad = delta_extent[i].bad;
      second = delta_extent[i+32'(delta_extent[i].length)];
      position_o[i].pair_length = delta_extent[i].length + second.length;
      position_o[i].pair_bad = second.bad;
    end
  end

endmodule
