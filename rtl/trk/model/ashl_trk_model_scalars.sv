// Scalar model items of the track trigger, both banks in flip-flops. We take
// loads and read-backs from the load bus like any item memory, decode every item
// of both banks all the time, and register the decoded items with their error
// marks for the units, which pick the bank of their crossing.
module ashl_trk_model_scalars
  import ashl_pkg::GEN_W;
  import ashl_pkg::ITEM_ADDR_W;
  import ashl_trk_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  trk_load_req_t                      request_i,
    output logic            [      ITEM_W-1:0] rdata_o,
    output logic            [ITEM_CHECK_W-1:0] rcheck_o,
    output trk_scalars_t    [             1:0] scalars_o,
    output trk_scalar_err_t [             1:0] err_o,
    output logic            [       GEN_W-1:0] gen_active_o
);

  // Item slots: PATTERN_COUNT, MATCH_MIN, DUP_MIN, GENERATION, CHI2_CUT, SS_PHI, SS_Z
  localparam int unsigned SlotPatternCount = 0;
  localparam int unsigned SlotMatchMin = 1;
  localparam int unsigned SlotDupMin = 2;
  localparam int unsigned SlotGeneration = 3;
  localparam int unsigned SlotChi2Cut = 4;
  localparam int unsigned SlotSsPhi = SlotChi2Cut + NUM_SETS;
  localparam int unsigned SlotSsZ = SlotSsPhi + NUM_LAYERS;
  localparam int unsigned CountW = PATTERN_IDX_W;

  function automatic logic [ITEM_ADDR_W-1:0] slot_address(int unsigned slot);
    if (slot >= SlotSsZ) return ITEM_SS_Z + ITEM_ADDR_W'(slot - SlotSsZ);
    if (slot >= SlotSsPhi) return ITEM_SS_PHI + ITEM_ADDR_W'(slot - SlotSsPhi);
    if (slot >= SlotChi2Cut) return ITEM_CHI2_CUT + ITEM_ADDR_W'(slot - SlotChi2Cut);
    return ITEM_PATTERN_COUNT + ITEM_ADDR_W'(slot);
  endfunction

  logic [1:0][NUM_SCALARS-1:0][ITEM_CW_W-1:0] cw_q;
  logic [NUM_SCALARS-1:0] hit;
  logic [ITEM_CW_W-1:0] read_cw;
  logic [ITEM_CW_W-1:0] read_q;
  logic [1:0][NUM_SCALARS-1:0][ITEM_W-1:0] data;
  logic [1:0][NUM_SCALARS-1:0] sbe;
  logic [1:0][NUM_SCALARS-1:0] dbe;
  trk_scalars_t [1:0] scalars_d;
  trk_scalars_t [1:0] scalars_q;
  trk_scalar_err_t [1:0] err_d;
  trk_scalar_err_t [1:0] err_q;
  logic shadow_q;
  logic [GEN_W-1:0] gen_active_q;

  // Address decode
  for (genvar slot = 0; slot < NUM_SCALARS; slot++) begin : g_hit
    assign hit[slot] = request_i.addr == slot_address(slot);
  end

  // Item store, contents not reset
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NUM_SCALARS; slot++) begin
      if (request_i.wr_valid && hit[slot]) begin
        cw_q[request_i.bank][slot] <= {
          request_i.wcheck[ITEM_CHECK_W-1:0], request_i.wdata[ITEM_W-1:0]
        };
      end
    end
  end

  // Read-back
  // We hold the codeword until the next read, because the window samples it exactly
  // LOAD_RD_LAT cycles after the request and no other read can come in between.
  always_comb begin
    read_cw = '0;
    for (int unsigned slot = 0; slot < NUM_SCALARS; slot++) begin
      read_cw |= hit[slot] ? cw_q[request_i.bank][slot] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else if (request_i.rd_valid) begin
      read_q <= read_cw;
    end
  end

  assign rdata_o  = read_q[ITEM_W-1:0];
  assign rcheck_o = read_q[ITEM_CW_W-1:ITEM_W];

  // Decode
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar slot = 0; slot < NUM_SCALARS; slot++) begin : g_slot
      ashl_secded_dec #(
          .DATA_W(ITEM_W)
      ) u_dec (
          .data_i (cw_q[b][slot][ITEM_W-1:0]),
          .check_i(cw_q[b][slot][ITEM_CW_W-1:ITEM_W]),
          .data_o (data[b][slot]),
          .sbe_o  (sbe[b][slot]),
          .dbe_o  (dbe[b][slot])
      );
    end
  end

  // Item fields
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      if (data[b][SlotPatternCount][CountW-1:0] > CountW'(NUM_PATTERNS)) begin
        scalars_d[b].pattern_count = (CountW + 1)'(NUM_PATTERNS);
      end else begin
        scalars_d[b].pattern_count = (CountW + 1)'(data[b][SlotPatternCount][CountW-1:0]);
      end
      scalars_d[b].match_min  = data[b][SlotMatchMin][2:0];
      scalars_d[b].dup_min    = data[b][SlotDupMin][2:0];
      scalars_d[b].generation = data[b][SlotGeneration][GEN_W-1:0];
      for (int unsigned s = 0; s < NUM_SETS; s++) begin
        scalars_d[b].chi2_cut[s] = data[b][SlotChi2Cut+s][CHI2_W-1:0];
      end
      for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
        scalars_d[b].ss[l].phi_offset = data[b][SlotSsPhi+l][PHI_W-1:0];
        scalars_d[b].ss[l].phi_shift  = data[b][SlotSsPhi+l][PHI_W+:SHIFT_W];
        scalars_d[b].ss[l].z_offset   = data[b][SlotSsZ+l][Z_W-1:0];
        scalars_d[b].ss[l].z_shift    = data[b][SlotSsZ+l][Z_W+:SHIFT_W];
      end
    end
  end

  // Error marks by reading unit
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      err_d[b].stub_sbe  = |sbe[b][SlotSsZ+NUM_LAYERS-1:SlotSsPhi];
      err_d[b].stub_dbe  = |dbe[b][SlotSsZ+NUM_LAYERS-1:SlotSsPhi];
      err_d[b].match_sbe = sbe[b][SlotPatternCount] || sbe[b][SlotMatchMin];
      err_d[b].match_dbe = dbe[b][SlotPatternCount] || dbe[b][SlotMatchMin];
      err_d[b].sel_sbe   = (|sbe[b][SlotSsPhi-1:SlotChi2Cut]) || sbe[b][SlotDupMin];
      err_d[b].sel_dbe   = (|dbe[b][SlotSsPhi-1:SlotChi2Cut]) || dbe[b][SlotDupMin];
      err_d[b].out_sbe   = sbe[b][SlotGeneration];
      err_d[b].out_dbe   = dbe[b][SlotGeneration];
    end
  end

  always_ff @(posedge clk_i) begin
    scalars_q <= scalars_d;
    err_q     <= err_d;
  end

  assign scalars_o = scalars_q;
  assign err_o = err_q;

  // Active bank generation
  // We take the bank that the load bus does not name, which is the active one. Going
  // through the load bus register gives GEN_ACTIVE the classifier's delay after a swap.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_q <= 1'b1;
    end else begin
      shadow_q <= request_i.bank;
    end
  end

  always_ff @(posedge clk_i) begin
    gen_active_q <= scalars_q[!shadow_q].generation;
  end

  assign gen_active_o = gen_active_q;

endmodule
