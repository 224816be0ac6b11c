// Monitor. We watch the crossings as they are released and keep rate counts
// and a spy buffer of the newest records, and the playback injector can stand
// in for the link inputs at the receiver. Register requests from the register
// block are split into the rate, spy and playback pages.
module ashl_mon
  import ashl_pkg::*;
#(
    parameter bit CASCADE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    ashl_reg_request_if.slave req,
    ashl_csr_if.monitor csr,
    ashl_seq_if.mon seq,
    ashl_feat_if.mon feat,
    ashl_release_if.mon releases,
    input logic [NUM_LANES*LANE_W-1:0] link_data_i,
    input logic [NUM_LANES-1:0] link_valid_i,
    input logic [NUM_LANES-1:0] link_sof_i,
    output logic [NUM_LANES*LANE_W-1:0] link_data_o,
    output logic [NUM_LANES-1:0] link_valid_o,
    output logic [NUM_LANES-1:0] link_sof_o
);

  localparam logic [7:0] PageRate = REG_RATE_PRE[15:8];
  localparam logic [7:0] PageSpy = REG_SPY_CTRL[15:8];
  localparam logic [7:0] PagePlay = REG_PB_CTRL[15:8];

  ashl_reg_request_if rate_req ();
  ashl_reg_request_if spy_req ();
  ashl_reg_request_if play_req ();

  // Page split
  logic [7:0] page;
  logic       stray;

  assign page = req.addr[15:8];
  assign stray = req.req && !(page inside {PageRate, PageSpy, PagePlay});

  assign rate_req.req = req.req && page == PageRate;
  assign rate_req.we = req.we;
  assign rate_req.addr = req.addr;
  assign rate_req.wdata = req.wdata;

  assign spy_req.req = req.req && page == PageSpy;
  assign spy_req.we = req.we;
  assign spy_req.addr = req.addr;
  assign spy_req.wdata = req.wdata;

  assign play_req.req = req.req && page == PagePlay;
  assign play_req.we = req.we;
  assign play_req.addr = req.addr;
  assign play_req.wdata = req.wdata;

  // Answers, registered once
  // A page that flags err without ack is answered as refused all the same.
  logic                  answer;
  logic                  refuse;
  logic [AXI_DATA_W-1:0] answer_data;

  assign answer = stray || rate_req.ack || rate_req.err || spy_req.ack || spy_req.err
                  || play_req.ack || play_req.err;
  assign refuse = stray || rate_req.err || spy_req.err || play_req.err;

  always_comb begin
    answer_data = '0;
    if (rate_req.ack) answer_data = rate_req.rdata;
    if (spy_req.ack) answer_data = spy_req.rdata;
    if (play_req.ack) answer_data = play_req.rdata;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req.ack <= 1'b0;
      req.err <= 1'b0;
    end else begin
      req.ack <= answer;
      req.err <= answer && refuse;
    end
  end

  always_ff @(posedge clk_i) begin
    req.rdata <= refuse ? '0 : answer_data;
  end

  // Rate counters, standalone build only
  if (!CASCADE) begin : g_rate
    ashl_mon_rate u_rate (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .dp_rst_ni(dp_rst_ni),
        .req      (rate_req),
        .releases (releases),
        .done_o   (csr.rate_done)
    );
  end else begin : g_no_rate
    assign rate_req.ack   = 1'b0;
    assign rate_req.err   = rate_req.req;
    assign rate_req.rdata = '0;
    assign csr.rate_done  = 1'b0;
  end

  // Spy buffer
  ashl_mon_spy u_spy (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .req      (spy_req),
      .feat     (feat),
      .releases (releases),
      .frozen_o (csr.spy_frozen)
  );

  // Playback injector
  ashl_mon_play u_play (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dp_rst_ni   (dp_rst_ni),
      .req         (play_req),
      .seq         (seq),
      .rx_offset_i (csr.cfg.rx_offset),
      .link_data_i (link_data_i),
      .link_valid_i(link_valid_i),
      .link_sof_i  (link_sof_i),
      .link_data_o (link_data_o),
      .link_valid_o(link_valid_o),
      .link_sof_o  (link_sof_o),
      .done_o      (csr.pb_done)
  );

endmodule
