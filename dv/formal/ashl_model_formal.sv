// Model store with free requests, slot starts and soft resets, for the model proof
module ashl_model_formal
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  soft_reset_i,
    input logic                  req_i,
    input logic                  we_i,
    input logic [AXI_ADDR_W-1:0] addr_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic                  seq_locked_i,
    input logic                  slot_start_i,
    input logic [     XID_W-1:0] slot_xid_i
);

  ashl_csr_if csr ();
  ashl_model_request_if model_request ();
  ashl_bank_if bank ();
  ashl_load_if load ();

  assign csr.cfg             = '0;
  assign csr.soft_reset      = soft_reset_i;
  assign model_request.req   = req_i;
  assign model_request.we    = we_i;
  assign model_request.addr  = addr_i;
  assign model_request.wdata = wdata_i;
  assign bank.seq_locked     = seq_locked_i;
  assign bank.slot_start     = slot_start_i;
  assign bank.slot_xid       = slot_xid_i;

  // Read-back is not under proof
  assign load.rdata_sort     = '0;
  assign load.rcheck_sort    = '0;
  assign load.rdata_feat     = '0;
  assign load.rcheck_feat    = '0;
  assign load.rdata_tree     = '0;
  assign load.rcheck_tree    = '0;
  assign load.rdata_score    = '0;
  assign load.rcheck_score   = '0;
  assign load.rdata_xform    = '0;
  assign load.rcheck_xform   = '0;
  assign load.gen_active     = '0;

  ashl_model #(
      .CASCADE(CASCADE)
  ) u_model (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .csr   (csr),
      .model_request  (model_request),
      .bank  (bank),
      .load  (load)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Previous cycle
  logic rst_q;
  logic active_q;
  logic armed_slot_q;
  logic now_taken_q;
  logic refused_write_q;

  logic armed_slot;
  logic refused_write;

  assign armed_slot = u_model.armed && !soft_reset_i && slot_start_i && slot_xid_i == u_model.arm_xid;
  assign refused_write = u_model.data_write && (u_model.armed || u_model.draining);

  always_ff @(posedge clk_i) begin
    rst_q           <= rst_ni;
    active_q        <= u_model.active;
    armed_slot_q    <= armed_slot;
    now_taken_q     <= u_model.ctrl_write && u_model.op_wdata[31] && !u_model.ctrl_refused;
    refused_write_q <= rst_ni && refused_write;
  end

  logic checking;

  assign checking = started_q && rst_ni;

  always_comb begin
    if (checking) begin
      // Swap only for the armed crossing, and always for it
      assert ((bank.tag == bank.active) != armed_slot);

      // Shadow write while armed or draining
      assert (!refused_write_q || (model_request.ack && model_request.err && !load.wr_valid && !model_request.swap_armed));

      // No load into a bank being drained, nor into the active bank
      assert (!load.wr_valid || (!model_request.swap_draining && !model_request.swap_armed && load.bank != bank.active));
    end
  end

  always_ff @(posedge clk_i) begin
    if (checking && rst_q) begin
      assert (u_model.active == active_q || armed_slot_q || now_taken_q);
    end
  end

endmodule
