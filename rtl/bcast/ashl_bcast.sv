// Feature broadcast. We register the two beats of a crossing once and fan them
// out to every engine, where each of the two windows rotates the beat by its
// start offset. Local file entry i then always takes lane i mod 32 of one
// rotated beat, so an engine loads its file with fixed wiring.
module ashl_bcast
  import ashl_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic                      clk_i,
    input logic                      dp_rst_ni,
          ashl_feat_if.snk           feat,
          ashl_feature_file_if.bcast feature_file
);

  localparam int unsigned LANE_IDX_W = $clog2(FEAT_UNITS);

  typedef logic [FEAT_UNITS-1:0][FEAT_W-1:0] beat_t;

  // Beat rotation
  function automatic beat_t rotate(beat_t lanes, logic [LANE_IDX_W-1:0] amount);
    beat_t result;
    for (int unsigned k = 0; k < FEAT_UNITS; k++) begin
      result[k] = lanes[LANE_IDX_W'(k)+amount];
    end
    return result;
  endfunction

  logic          in_valid;
  logic          in_beat;
  crossing_ctx_t in_ctx;
  beat_t         in_feature;
  logic          copy_q;

  // Entry register
  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      in_valid <= 1'b0;
      in_beat  <= 1'b0;
    end else begin
      in_valid <= feat.valid;
      in_beat  <= feat.beat;
    end
  end

  always_ff @(posedge clk_i) begin
    in_ctx     <= feat.ctx;
    in_feature <= feat.feature;
  end

  // File copy
  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      copy_q <= 1'b0;
    end else if (in_valid && in_beat) begin
      copy_q <= !copy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      feature_file.valid <= 1'b0;
      feature_file.beat  <= 1'b0;
      feature_file.copy  <= 1'b0;
    end else begin
      feature_file.valid <= in_valid;
      feature_file.beat  <= in_beat;
      feature_file.copy  <= copy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    feature_file.ctx <= in_ctx;
  end

  // Window filters
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    windows_t                    window;
    logic     [  FEAT_IDX_W-1:0] start_b;
    logic     [  WINDOW_LEN_W:0] end_b;
    logic     [NUM_FEATURES-1:0] in_a;
    logic     [NUM_FEATURES-1:0] in_b;
    logic     [NUM_FEATURES-1:0] write;

    assign window  = feature_file.windows[e][in_ctx.bank];
    assign start_b = window.base_b - window.len_a[FEAT_IDX_W-1:0];
    assign end_b   = {1'b0, window.len_a} + {1'b0, window.len_b};

    // Entry i of window A holds feature base_a + i, whose top bit is its beat.
    always_comb begin
      for (int unsigned i = 0; i < NUM_FEATURES; i++) begin
        logic [FEAT_IDX_W-1:0] source_a;
        logic [FEAT_IDX_W-1:0] source_b;
        source_a = window.base_a + FEAT_IDX_W'(i);
        source_b = start_b + FEAT_IDX_W'(i);
        in_a[i]  = WINDOW_LEN_W'(i) < window.len_a;
        in_b[i]  = !in_a[i] && ((WINDOW_LEN_W + 1)'(i) < end_b);
        if (in_a[i]) begin
          write[i] = source_a[FEAT_IDX_W-1] == in_beat;
        end else if (in_b[i]) begin
          write[i] = source_b[FEAT_IDX_W-1] == in_beat;
        end else begin
          write[i] = !in_beat;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!dp_rst_ni) begin
        feature_file.wr[e] <= '0;
      end else begin
        feature_file.wr[e] <= in_valid ? write : '0;
      end
    end

    always_ff @(posedge clk_i) begin
      feature_file.lane_a[e] <= rotate(in_feature, window.base_a[LANE_IDX_W-1:0]);
      feature_file.lane_b[e] <= rotate(in_feature, start_b[LANE_IDX_W-1:0]);
      feature_file.sel_b[e]  <= in_b;
      feature_file.zero[e]   <= ~(in_a | in_b);
    end
  end

endmodule
