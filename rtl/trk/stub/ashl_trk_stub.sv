// Stub former. We take one frame word of 16 stubs per cycle, give each stub its
// superstrip from the layer's parameters in the crossing's bank, and drop the
// stubs of bad layers and the ones out of range. The kept stubs are numbered per
// layer in arrival order by a running count and a prefix count over the lanes,
// and appended to the crossing's list copy. The hit maps and counts of a
// crossing leave three cycles after its last word.
module ashl_trk_stub
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic dp_rst_ni,
    ashl_link_if.snk link,
    ashl_trk_items_if.unit items,
    ashl_trk_hits_if.src hits
);

  localparam int unsigned NumLanes = ashl_pkg::NUM_LANES;
  localparam int unsigned LaneCountW = $clog2(NumLanes + 1);
  localparam int unsigned DeltaPhiW = PHI_W + 1;
  localparam int unsigned DeltaZW = Z_W + 1;
  localparam int unsigned PositionW = LIST_COUNT_W;

  function automatic logic [LaneCountW-1:0] count_ones(logic [NumLanes-1:0] bits);
    logic [LaneCountW-1:0] count;
    count = '0;
    for (int unsigned n = 0; n < NumLanes; n++) begin
      count = count + LaneCountW'(bits[n]);
    end
    return count;
  endfunction

  // Superstrip parameters of a layer, zero for layers 6 and 7
  function automatic ss_param_t layer_param(ss_param_t [NUM_LAYERS-1:0] param,
                                            logic [LAYER_W-1:0] layer);
    ss_param_t selected;
    selected = '0;
    for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
      if (layer == LAYER_W'(l)) selected = param[l];
    end
    return selected;
  endfunction

  // Offsets and range check
  stub_word_t [NumLanes-1:0] word_stub;
  ss_param_t [NumLanes-1:0] word_param;
  logic [NumLanes-1:0] word_valid;
  logic [NumLanes-1:0] word_good_layer;
  logic [NumLanes-1:0][DeltaPhiW-1:0] word_dphi;
  logic [NumLanes-1:0][DeltaZW-1:0] word_dz;
  logic [NumLanes-1:0] word_in_range;

  always_comb begin
    logic [PHI_W-1:0] phi_high;
    logic [  Z_W-1:0] z_high;
    for (int unsigned n = 0; n < NumLanes; n++) begin
      word_stub[n] = stub_word_t'(link.payload[n]);
      word_param[n] = layer_param(items.scalars[link.ctx.bank].ss, word_stub[n].layer);
      word_valid[n] = word_stub[n].valid;
      word_good_layer[n] = word_stub[n].layer < LAYER_W'(NUM_LAYERS);
      word_dphi[n] = DeltaPhiW'(word_stub[n].phi) - DeltaPhiW'(word_param[n].phi_offset);
      word_dz[n] = DeltaZW'($signed(word_stub[n].z)) - DeltaZW'($signed(word_param[n].z_offset));

      // A bin is in range when no bit above the bin width survives the shift
      phi_high = {PHI_W{1'b1}} << (32'(word_param[n].phi_shift) + PHI_BIN_W);
      z_high = {Z_W{1'b1}} << (32'(word_param[n].z_shift) + Z_BIN_W);
      word_in_range[n] = !word_dphi[n][DeltaPhiW-1] && (word_dphi[n][PHI_W-1:0] & phi_high) == '0
          && !word_dz[n][DeltaZW-1] && (word_dz[n][Z_W-1:0] & z_high) == '0;
    end
  end

  logic take_valid_q;
  logic take_first_q;
  logic take_last_q;
  ashl_pkg::crossing_ctx_t take_ctx_q;
  logic take_sbe_q;
  logic take_dbe_q;
  logic [LaneCountW-1:0] take_stubs_q;
  logic [LaneCountW-1:0] take_bad_layer_q;
  logic [NumLanes-1:0] take_live_q;
  logic [NumLanes-1:0] take_in_range_q;
  logic [NumLanes-1:0][LAYER_W-1:0] take_layer_q;
  logic [NumLanes-1:0][PHI_W-1:0] take_phi_q;
  logic [NumLanes-1:0][Z_W-1:0] take_z_q;
  logic [NumLanes-1:0][DeltaPhiW-1:0] take_dphi_q;
  logic [NumLanes-1:0][DeltaZW-1:0] take_dz_q;
  logic [NumLanes-1:0][SHIFT_W-1:0] take_phi_shift_q;
  logic [NumLanes-1:0][SHIFT_W-1:0] take_z_shift_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      take_valid_q <= 1'b0;
    end else begin
      take_valid_q <= link.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link.valid) begin
      take_first_q     <= link.sof;
      take_last_q      <= link.eof;
      take_ctx_q       <= link.ctx;
      take_sbe_q       <= items.err[link.ctx.bank].stub_sbe;
      take_dbe_q       <= items.err[link.ctx.bank].stub_dbe;
      take_stubs_q     <= count_ones(word_valid);
      take_bad_layer_q <= count_ones(word_valid & ~word_good_layer);
      take_live_q      <= word_valid & word_good_layer;
      take_in_range_q  <= word_in_range;
      for (int unsigned n = 0; n < NumLanes; n++) begin
        take_layer_q[n]     <= word_stub[n].layer;
        take_phi_q[n]       <= word_stub[n].phi;
        take_z_q[n]         <= word_stub[n].z;
        take_dphi_q[n]      <= word_dphi[n];
        take_dz_q[n]        <= word_dz[n];
        take_phi_shift_q[n] <= word_param[n].phi_shift;
        take_z_shift_q[n]   <= word_param[n].z_shift;
      end
    end
  end

  // Superstrips and list positions
  logic [NumLanes-1:0] take_kept;
  stub_entry_t [NumLanes-1:0] take_entry;
  logic [NUM_LAYERS-1:0][NumLanes-1:0] take_in_layer;
  logic [NUM_LAYERS-1:0][LaneCountW-1:0] take_total;
  logic [NUM_LAYERS-1:0][PositionW-1:0] take_base;
  logic [NUM_LAYERS-1:0][PositionW-1:0] take_fill;
  logic [NumLanes-1:0][PositionW-1:0] take_position;
  logic [NUM_LAYERS-1:0][PositionW-1:0] fill_q;

  always_comb begin
    logic [PHI_BIN_W-1:0] phi_bin;
    logic [  Z_BIN_W-1:0] z_bin;
    logic [ NumLanes-1:0] earlier;
    logic [  PositionW:0] sum;
    take_kept = take_live_q & take_in_range_q;
    for (int unsigned n = 0; n < NumLanes; n++) begin
      phi_bin = PHI_BIN_W'(take_dphi_q[n][PHI_W-1:0] >> take_phi_shift_q[n]);
      z_bin = Z_BIN_W'(take_dz_q[n][Z_W-1:0] >> take_z_shift_q[n]);
      take_entry[n].ss = {phi_bin, z_bin};
      take_entry[n].phi = take_phi_q[n];
      take_entry[n].z = take_z_q[n];
    end

    for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
      for (int unsigned n = 0; n < NumLanes; n++) begin
        take_in_layer[l][n] = take_kept[n] && take_layer_q[n] == LAYER_W'(l);
      end
      take_total[l] = count_ones(take_in_layer[l]);
      take_base[l] = take_first_q ? '0 : fill_q[l];
      sum = (PositionW + 1)'(take_base[l]) + (PositionW + 1)'(take_total[l]);
      take_fill[l] = sum > (PositionW + 1)'(LIST_DEPTH) ? PositionW'(LIST_DEPTH) : PositionW'(sum);
    end

    // A kept stub goes after the earlier stubs of its layer, this beat's included
    for (int unsigned n = 0; n < NumLanes; n++) begin
      for (int unsigned m = 0; m < NumLanes; m++) begin
        earlier[m] = m < n && take_kept[m] && take_layer_q[m] == take_layer_q[n];
      end
      take_position[n] = PositionW'(count_ones(earlier)) +
          take_base[take_layer_q[n]<LAYER_W'(NUM_LAYERS)?take_layer_q[n] : '0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      fill_q <= '0;
    end else if (take_valid_q) begin
      fill_q <= take_fill;
    end
  end

  logic bin_valid_q;
  logic bin_first_q;
  logic bin_last_q;
  ashl_pkg::crossing_ctx_t bin_ctx_q;
  logic bin_sbe_q;
  logic bin_dbe_q;
  logic [LaneCountW-1:0] bin_stubs_q;
  logic [LaneCountW-1:0] bin_bad_layer_q;
  logic [LaneCountW-1:0] bin_out_of_range_q;
  logic [NumLanes-1:0] bin_kept_q;
  logic [NumLanes-1:0][LAYER_W-1:0] bin_layer_q;
  logic [NumLanes-1:0][PositionW-1:0] bin_position_q;
  stub_entry_t [NumLanes-1:0] bin_entry_q;
  logic [NUM_LAYERS-1:0][PositionW-1:0] bin_fill_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      bin_valid_q <= 1'b0;
    end else begin
      bin_valid_q <= take_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_valid_q) begin
      bin_first_q        <= take_first_q;
      bin_last_q         <= take_last_q;
      bin_ctx_q          <= take_ctx_q;
      bin_sbe_q          <= take_sbe_q;
      bin_dbe_q          <= take_dbe_q;
      bin_stubs_q        <= take_stubs_q;
      bin_bad_layer_q    <= take_bad_layer_q;
      bin_out_of_range_q <= count_ones(take_live_q & ~take_in_range_q);
      bin_kept_q         <= take_kept;
      bin_layer_q        <= take_layer_q;
      bin_position_q     <= take_position;
      bin_entry_q        <= take_entry;
      bin_fill_q         <= take_fill;
    end
  end

  // List entries and hit maps
  logic [NumLanes-1:0] bin_placed;
  logic [NumLanes-1:0][STUB_IDX_W-1:0] bin_slot;
  logic [NUM_LAYERS-1:0][NUM_SS-1:0] bin_hits;

  always_comb begin
    for (int unsigned n = 0; n < NumLanes; n++) begin
      bin_placed[n] = bin_kept_q[n] && bin_position_q[n] < PositionW'(LIST_DEPTH);
      bin_slot[n]   = bin_position_q[n][STUB_IDX_W-1:0];
    end

    for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
      bin_hits[l] = '0;
      for (int unsigned n = 0; n < NumLanes; n++) begin
        if (bin_placed[n] && bin_layer_q[n] == LAYER_W'(l)) begin
          bin_hits[l][bin_entry_q[n].ss] = 1'b1;
        end
      end
    end
  end

  logic [COPY_W-1:0] copy_q;
  logic framed_q;

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      copy_q   <= '0;
      framed_q <= 1'b0;
    end else if (bin_valid_q) begin
      framed_q <= (bin_first_q || framed_q) && !bin_last_q;
      if (bin_last_q) begin
        copy_q <= copy_q + 1'b1;
      end
    end
  end

  ashl_trk_stub_list u_list (
      .clk_i     (clk_i),
      .dp_rst_ni (dp_rst_ni),
      .write_i   (bin_valid_q),
      .clear_i   (bin_first_q),
      .copy_i    (copy_q),
      .place_i   (bin_placed),
      .layer_i   (bin_layer_q),
      .slot_i    (bin_slot),
      .entry_i   (bin_entry_q),
      .fill_i    (bin_fill_q),
      .rd_copy_i (hits.rd_copy),
      .rd_count_o(hits.rd_count),
      .rd_entry_o(hits.rd_entry)
  );

  // Crossing context, accumulated over the beats
  trk_ctx_t bin_start;
  trk_ctx_t bin_next;
  logic bin_ecc;
  logic ecc_q;
  logic out_valid_q;
  trk_ctx_t out_ctx_q;
  logic [NUM_LAYERS-1:0][NUM_SS-1:0] out_hits_q;

  always_comb begin
    bin_start = bin_first_q ? '0 : out_ctx_q;
    bin_ecc = (!bin_first_q && ecc_q) || bin_dbe_q;

    bin_next = bin_start;
    bin_next.xid = bin_ctx_q.xid;
    bin_next.bank = bin_ctx_q.bank;
    bin_next.copy = copy_q;
    bin_next.sbe = bin_start.sbe || bin_ctx_q.sbe || bin_sbe_q;
    bin_next.counts.stubs = bin_start.counts.stubs + STUB_COUNT_W'(bin_stubs_q);
    bin_next.counts.drop_layer = bin_start.counts.drop_layer + STUB_COUNT_W'(bin_bad_layer_q);
    bin_next.counts.drop_range = bin_start.counts.drop_range + STUB_COUNT_W'(bin_out_of_range_q);
    bin_next.counts.drop_list = bin_start.counts.drop_list +
        STUB_COUNT_W'(count_ones(bin_kept_q & ~bin_placed));
    bin_next.counts.roads = '0;
    bin_next.counts.fits = '0;
    bin_next.trunc = '0;
    bin_next.trunc[TRUNC_LIST] = bin_next.counts.drop_list != '0;

    // Link flags are final on the last word
    bin_next.flags = bin_ctx_q.flags;
    bin_next.flags[FLAG_ECC] = bin_ctx_q.flags[FLAG_ECC] || bin_ecc;
    bin_next.flags[FLAG_TRUNC] = bin_ctx_q.flags[FLAG_TRUNC] || bin_next.trunc[TRUNC_LIST];
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= bin_valid_q && bin_last_q && (bin_first_q || framed_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (bin_valid_q) begin
      out_ctx_q <= bin_next;
      ecc_q <= bin_ecc;
      for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
        out_hits_q[l] <= (bin_first_q ? '0 : out_hits_q[l]) | bin_hits[l];
      end
    end
  end

  assign hits.valid = out_valid_q;
  assign hits.ctx   = out_ctx_q;
  assign hits.hits  = out_hits_q;

endmodule
