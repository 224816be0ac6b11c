// Assertions for the track output controller
module ashl_trk_out_chk
  import ashl_trk_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH = 16
) (
    input logic                               clk_i,
    input logic                               dp_rst_ni,
    input logic                               t0_i,
    input logic        [ ashl_pkg::XID_W-1:0] xid_i,
    input logic        [           LAT_W-1:0] latency_i,
    input logic                               slot_pop_i,
    input logic                               slot_empty_i,
    input logic                               release_valid_i,
    input logic        [ ashl_pkg::XID_W-1:0] release_xid_i,
    input logic        [ashl_pkg::FLAG_W-1:0] release_flags_i,
    input trk_counts_t                        release_counts_i,
    input logic        [   TRACK_COUNT_W-1:0] release_tracks_i,
    input logic        [   NUM_OUT_LANES-1:0] trk_valid_i,
    input logic        [   NUM_OUT_LANES-1:0] trk_sof_i
);

  localparam int unsigned LastWord = ashl_pkg::FRAME_WORDS - 1;
  localparam logic [ashl_pkg::FLAG_W-1:0] DefaultOnly = 1 << FLAG_DEFAULT;

  // T0 and ID history
  logic [L_MAX-1:0]                      t0_history;
  logic [L_MAX-1:0][ashl_pkg::XID_W-1:0] xid_history;
  logic [LAT_W-1:0]                      back;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      t0_history <= '0;
    end else begin
      t0_history <= {t0_history[L_MAX-2:0], t0_i};
    end
    xid_history <= {xid_history[L_MAX-2:0], xid_i};
  end

  assign back = latency_i - LAT_W'(1);

  // Release slot queue
  int slot_count;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      slot_count <= 0;
    end else begin
      slot_count <= slot_count + int'(t0_i) - int'(slot_pop_i);
    end
  end

  a_slot_no_overflow :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      t0_i && !slot_pop_i |-> slot_count < SLOT_DEPTH);

  a_slot_empty_flag :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) slot_empty_i == (slot_count == 0));

  // Release at T0 + L for the expected crossing
  a_release_at_latency :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) release_valid_i == t0_history[back]);

  a_release_xid :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      release_valid_i |-> release_xid_i == xid_history[back]);

  a_default_empty :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      release_valid_i && release_flags_i[FLAG_DEFAULT] |-> (release_flags_i == DefaultOnly)
      && (release_tracks_i == '0) && (release_counts_i == '0));

  a_track_count :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      release_valid_i |-> release_tracks_i <= TRACK_COUNT_W'(NUM_TRACKS));

  // Frame framing, both lanes together
  a_lanes_valid :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) trk_valid_i == {NUM_OUT_LANES{trk_valid_i[0]}});

  a_lanes_sof :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) trk_sof_i == {NUM_OUT_LANES{trk_sof_i[0]}});

  a_sof_with_release :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) trk_sof_i[0] == release_valid_i);

  a_sof_valid :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) trk_sof_i[0] |-> trk_valid_i[0]);

  int word;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      word <= LastWord;
    end else if (trk_sof_i[0]) begin
      word <= 0;
    end else if (trk_valid_i[0]) begin
      word <= word + 1;
    end
  end

  a_frame_runs :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      trk_valid_i[0] && (trk_sof_i[0] || word < LastWord - 1) |=> trk_valid_i[0] && !trk_sof_i[0]);

  a_frame_ends :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      trk_valid_i[0] && !trk_sof_i[0] |-> word < LastWord);

endmodule

bind ashl_trk_out ashl_trk_out_chk #(
    .SLOT_DEPTH(SlotDepth)
) u_out_chk (
    .clk_i           (clk_i),
    .dp_rst_ni       (dp_rst_ni),
    .t0_i            (seq.t0),
    .xid_i           (seq.xid),
    .latency_i       (csr.latency),
    .slot_pop_i      (slot_pop),
    .slot_empty_i    (slot_empty),
    .release_valid_i (frames.valid),
    .release_xid_i   (frames.ctx.xid),
    .release_flags_i (frames.ctx.flags),
    .release_counts_i(frames.ctx.counts),
    .release_tracks_i(frames.tracks),
    .trk_valid_i     (trk_valid_o),
    .trk_sof_i       (trk_sof_o)
);
