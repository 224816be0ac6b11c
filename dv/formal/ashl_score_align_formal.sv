// Cascade alignment buffer with a free partner input, for the align proof
module ashl_score_align_formal
  import ashl_pkg::*;
(
    input logic              clk_i,
    input logic              dp_rst_ni,
    input logic              marker_i,
    input logic [ XID_W-1:0] marker_xid_i,
    input logic [       3:0] wait_i,
    input logic              crossing_i,
    input logic              casc_in_valid_i,
    input logic [CASC_W-1:0] casc_in_data_i,
    input logic              pick_i
);

  logic                   seq_locked_q;
  logic                   take_valid;
  logic       [XID_W-1:0] take_xid;
  logic                   take_present;
  casc_word_t             take_word;

  ashl_score_align u_align (
      .clk_i          (clk_i),
      .dp_rst_ni      (dp_rst_ni),
      .seq_locked_i   (seq_locked_q),
      .marker_i       (marker_i),
      .marker_xid_i   (marker_xid_i),
      .wait_i         (wait_i),
      .crossing_i     (crossing_i),
      .casc_in_valid_i(casc_in_valid_i),
      .casc_in_data_i (casc_in_data_i),
      .take_valid_o   (take_valid),
      .take_xid_o     (take_xid),
      .take_present_o (take_present),
      .take_word_o    (take_word)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Sequencer that locks on the first marker and stays locked until the datapath reset
  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      seq_locked_q <= 1'b0;
    end else if (marker_i) begin
      seq_locked_q <= 1'b1;
    end
  end

  // Wait point is written only in soft reset
  logic [3:0] wait_q;

  always_ff @(posedge clk_i) begin
    wait_q <= wait_i;
  end

  always_comb begin
    if (!started_q) assume (!dp_rst_ni);
    if (started_q && dp_rst_ni) assume (wait_i == wait_q);
  end

  // A crossing that has taken a word takes no other until a new one is kept
  logic             used_q;
  logic [XID_W-1:0] used_xid_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      used_q <= 1'b0;
    end else if (!used_q && pick_i && take_valid && take_present) begin
      used_q     <= 1'b1;
      used_xid_q <= take_xid;
    end else if (used_q && u_align.keep && u_align.head_xid_q == used_xid_q) begin
      used_q <= 1'b0;
    end
  end

  logic [XID_W-1:0] ahead[CASC_KEEP];

  always_comb begin
    for (int i = 0; i < CASC_KEEP; i++) begin
      ahead[i] = u_align.entry_q[i].xid - u_align.next_xid_q;
    end
  end

  always_comb begin
    if (started_q && dp_rst_ni) begin
      // Never for another crossing
      if (take_valid && take_present) assert (take_word.xid == take_xid);

      // At most once
      if (used_q && take_valid && take_present) assert (take_xid != used_xid_q);

      // Kept words belong to the next four deadlines, so none goes stale
      for (int i = 0; i < CASC_KEEP; i++) begin
        if (u_align.held_q[i]) begin
          assert (ahead[i] < XID_W'(CASC_KEEP) && u_align.entry_q[i].xid[1:0] == 2'(i));
        end
        if (used_q && u_align.held_q[i]) assert (u_align.entry_q[i].xid != used_xid_q);
      end

      // Nothing is assembled or kept before the lock
      if (!seq_locked_q) assert (u_align.assembly_q == 2'd0 && u_align.held_q == '0);
    end
  end

endmodule
