// Assertions of the combination builder, bound into every ashl_trk_comb
module ashl_trk_comb_chk
  import ashl_trk_pkg::*;
(
    input logic clk_i,
    input logic dp_rst_ni,
    input logic roads_valid_i,
    input logic [COPY_W-1:0] roads_copy_i,
    input logic rd_valid_i,
    input logic [COPY_W-1:0] rd_copy_i,
    input logic slots_valid_i,
    input logic [NUM_TRUNC-1:0] slots_trunc_i,
    input logic slots_trunc_flag_i,
    input logic [SLOT_COUNT_W-1:0] slots_fits_i,
    input slot_t [NUM_SLOTS-1:0] slots_slot_i
);

  // Occupied slots first, in road and combination order, the rest all zero
  function automatic logic slots_ordered(slot_t [NUM_SLOTS-1:0] slot,
                                         logic [SLOT_COUNT_W-1:0] fits);
    logic ordered;
    ordered = 1'b1;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (slot[s].valid != (s < fits)) ordered = 1'b0;
      if (!slot[s].valid && slot[s] != '0) ordered = 1'b0;
      if (s > 0 && slot[s].valid) begin
        if ({slot[s].road, slot[s].comb} <= {slot[s-1].road, slot[s-1].comb}) ordered = 1'b0;
        if (slot[s].comb != '0 && slot[s].road != slot[s-1].road) ordered = 1'b0;
      end
      if (s == 0 && slot[s].comb != '0) ordered = 1'b0;
    end
    return ordered;
  endfunction

  // An empty layer of a slot carries no stub
  function automatic logic empty_layers_zero(slot_t [NUM_SLOTS-1:0] slot);
    logic zero;
    zero = 1'b1;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      for (int unsigned l = 0; l < NUM_LAYERS; l++) begin
        if (!slot[s].stub_valid[l] &&
            (slot[s].stub[l] != '0 || slot[s].phi[l] != '0 || slot[s].z[l] != '0)) begin
          zero = 1'b0;
        end
      end
    end
    return zero;
  endfunction

  // Datapath run history
  logic [LAT_COMB-1:0] run_q;
  logic [LAT_COMB-2:0] roads_history_q;
  logic ran_all;

  always_ff @(posedge clk_i) begin
    run_q <= {run_q[LAT_COMB-2:0], dp_rst_ni};
  end

  always_ff @(posedge clk_i) begin
    if (!dp_rst_ni) begin
      roads_history_q <= '0;
    end else begin
      roads_history_q <= {roads_history_q[LAT_COMB-3:0], roads_valid_i};
    end
  end

  assign ran_all = &run_q;

  // Road list spacing
  a_roads_spaced :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      roads_valid_i |-> roads_history_q == '0);

  // List read port
  a_read_held :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) roads_history_q != '0 |-> rd_valid_i);

  a_read_copy :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) $past(
      dp_rst_ni
  ) && $past(
      roads_valid_i
  ) |-> rd_copy_i == $past(
      roads_copy_i
  ));

  a_read_copy_stable :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) rd_valid_i && $past(
      rd_valid_i
  ) && !$past(
      roads_valid_i
  ) |-> $stable(
      rd_copy_i
  ));

  // Output timing
  a_valid_after_roads :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) $past(
      roads_valid_i, LAT_COMB
  ) && ran_all |-> slots_valid_i);

  a_valid_has_roads :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) slots_valid_i |-> $past(
      roads_valid_i, LAT_COMB
  ));

  // Slot layout and truncation
  a_slots_ordered :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) slots_valid_i |-> slots_ordered(
      slots_slot_i, slots_fits_i
  ));

  a_empty_layers :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) slots_valid_i |-> empty_layers_zero(
      slots_slot_i
  ));

  a_fits_full :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      slots_valid_i && slots_trunc_i[TRUNC_FITS] |->
      slots_fits_i == SLOT_COUNT_W'(NUM_SLOTS));

  a_trunc_flag :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni)
      slots_valid_i && slots_trunc_i != '0 |-> slots_trunc_flag_i);

endmodule

bind ashl_trk_comb ashl_trk_comb_chk u_comb_chk (
    .clk_i             (clk_i),
    .dp_rst_ni         (dp_rst_ni),
    .roads_valid_i     (roads.valid),
    .roads_copy_i      (roads.ctx.copy),
    .rd_valid_i        (lists.rd_valid),
    .rd_copy_i         (lists.rd_copy),
    .slots_valid_i     (slots.valid),
    .slots_trunc_i     (slots.ctx.trunc),
    .slots_trunc_flag_i(slots.ctx.flags[FLAG_TRUNC]),
    .slots_fits_i      (slots.ctx.counts.fits),
    .slots_slot_i      (slots.slot)
);
