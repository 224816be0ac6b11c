// Assertions of the stub former, bound into every ashl_trk_stub
module ashl_trk_stub_chk
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic dp_rst_ni,
    input logic link_valid_i,
    input logic link_sof_i,
    input logic link_eof_i,
    input logic [ashl_pkg::WORD_IDX_W-1:0] link_word_i,
    input logic [ashl_pkg::XID_W-1:0] link_xid_i,
    input logic link_bank_i,
    input logic write_i,
    input logic [COPY_W-1:0] write_copy_i,
    input logic [NUM_COPIES-1:0][NUM_LAYERS-1:0][LIST_COUNT_W-1:0] list_count_i,
    input stub_entry_t [NUM_COPIES-1:0][NUM_LAYERS-1:0][LIST_DEPTH-1:0] list_entry_i,
    input logic hits_valid_i,
    input trk_ctx_t hits_ctx_i,
    input logic [NUM_LAYERS-1:0][NUM_SS-1:0] hits_hits_i,
    input logic rd_valid_i,
    input logic [COPY_W-1:0] rd_copy_i,
    input logic [NUM_LAYERS-1:0][LIST_COUNT_W-1:0] rd_count_i
);

  localparam int unsigned WholeCycles = ashl_pkg::FRAME_WORDS + LAT_STUB;

  // Hit maps as the lists of a copy give them
  function automatic logic maps_match(logic [NUM_LAYERS-1:0][NUM_SS-1:0] hits,
                                      logic [NUM_LAYERS-1:0][LIST_COUNT_W-1:0] count,
                                      stub_entry_t [NUM_LAYERS-1:0][LIST_DEPTH-1:0] entry);
    logic [NUM_LAYERS-1:0][NUM_SS-1:0] expected;
    expected = '0;
    for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
      for (int unsigned e = 0; e < LIST_DEPTH; e++) begin
        if (LIST_COUNT_W'(e) < count[l]) expected[l][entry[l][e].ss] = 1'b1;
      end
    end
    return expected == hits;
  endfunction

  function automatic int unsigned listed(logic [NUM_LAYERS-1:0][LIST_COUNT_W-1:0] count);
    int unsigned sum;
    sum = 0;
    for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
      sum += int'(count[l]);
    end
    return sum;
  endfunction

  function automatic logic counts_bounded(logic [NUM_LAYERS-1:0][LIST_COUNT_W-1:0] count);
    logic bounded;
    bounded = 1'b1;
    for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
      if (count[l] > LIST_COUNT_W'(LIST_DEPTH)) bounded = 1'b0;
    end
    return bounded;
  endfunction

  // Datapath run history
  logic [WholeCycles-1:0] run_q;
  logic ran_whole;

  always_ff @(posedge clk_i) begin
    run_q <= {run_q[WholeCycles-2:0], dp_rst_ni};
  end

  assign ran_whole = &run_q;

  // Beat framing from the receiver
  ashl_trk_beat_chk #(
      .BEATS(ashl_pkg::FRAME_WORDS)
  ) u_beat_chk (
      .clk_i    (clk_i),
      .dp_rst_ni(dp_rst_ni),
      .valid_i  (link_valid_i),
      .sof_i    (link_sof_i),
      .eof_i    (link_eof_i),
      .beat_i   (link_word_i)
  );

  // Output timing
  a_hits_after_eof :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) hits_valid_i |-> $past(
      link_valid_i && link_eof_i, LAT_STUB
  ));

  a_eof_gives_hits :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) $past(
      link_valid_i && link_eof_i, LAT_STUB
  ) && ran_whole |-> hits_valid_i);

  a_crossing_kept :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) hits_valid_i |->
      hits_ctx_i.xid == $past(
      link_xid_i, LAT_STUB
  ) && hits_ctx_i.bank == $past(
      link_bank_i, LAT_STUB
  ));

  a_ctx_known :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) hits_valid_i |-> !$isunknown(
      hits_ctx_i
  ));

  // Copies in turn, and never written under a read
  logic copy_seen_q;
  logic [COPY_W-1:0] copy_last_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      copy_seen_q <= 1'b0;
    end else if (hits_valid_i) begin
      copy_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hits_valid_i) begin
      copy_last_q <= hits_ctx_i.copy;
    end
  end

  a_copy_turns :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      hits_valid_i && copy_seen_q |-> hits_ctx_i.copy == copy_last_q + 1'b1);

  a_copy_not_read :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      write_i && rd_valid_i |-> rd_copy_i != write_copy_i);

  a_read_count :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) counts_bounded(rd_count_i));

  // Counts, drops and maps of a crossing
  a_stub_balance :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) hits_valid_i |->
      int'(hits_ctx_i.counts.stubs) == int'(hits_ctx_i.counts.drop_layer)
      + int'(hits_ctx_i.counts.drop_range) + int'(hits_ctx_i.counts.drop_list)
      + listed(
      list_count_i[hits_ctx_i.copy]
  ));

  a_stub_bound :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      hits_valid_i |-> int'(hits_ctx_i.counts.stubs) <= MAX_STUBS);

  a_list_trunc :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) hits_valid_i |->
      hits_ctx_i.trunc[TRUNC_LIST] == (hits_ctx_i.counts.drop_list != '0));

  a_trunc_flag :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      hits_valid_i && hits_ctx_i.trunc != '0 |-> hits_ctx_i.flags[FLAG_TRUNC]);

  a_maps_from_lists :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) hits_valid_i |-> maps_match(
      hits_hits_i, list_count_i[hits_ctx_i.copy], list_entry_i[hits_ctx_i.copy]
  ));

endmodule

bind ashl_trk_stub ashl_trk_stub_chk u_stub_chk (
    .clk_i       (clk_i),
    .dp_rst_ni   (dp_rst_ni),
    .link_valid_i(link.valid),
    .link_sof_i  (link.sof),
    .link_eof_i  (link.eof),
    .link_word_i (link.word),
    .link_xid_i  (link.ctx.xid),
    .link_bank_i (link.ctx.bank),
    .write_i     (bin_valid_q),
    .write_copy_i(copy_q),
    .list_count_i(u_list.count_q),
    .list_entry_i(u_list.entry_q),
    .hits_valid_i(hits.valid),
    .hits_ctx_i  (hits.ctx),
    .hits_hits_i (hits.hits),
    .rd_valid_i  (hits.rd_valid),
    .rd_copy_i   (hits.rd_copy),
    .rd_count_i  (hits.rd_count)
);
