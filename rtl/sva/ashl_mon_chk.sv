// Assertions for the monitor register pages
module ashl_mon_chk
  import ashl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    ashl_reg_request_if.slave req,
    ashl_reg_request_if.mon rate_req,
    ashl_reg_request_if.mon spy_req,
    ashl_reg_request_if.mon play_req
);

  // Register block answer timeout
  localparam int unsigned AnswerMax = 6;

  logic                       open_q;
  logic [$clog2(AnswerMax):0] wait_q;
  logic [                2:0] page_open_q;
  logic [                2:0] page_req;
  logic [                2:0] page_answer;

  assign page_req = {play_req.req, spy_req.req, rate_req.req};
  assign page_answer = {
    play_req.ack || play_req.err, spy_req.ack || spy_req.err, rate_req.ack || rate_req.err
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      wait_q      <= '0;
      page_open_q <= '0;
    end else begin
      if (req.req) begin
        open_q <= 1'b1;
        wait_q <= '0;
      end else if (req.ack || req.err) begin
        open_q <= 1'b0;
      end else if (open_q) begin
        wait_q <= wait_q + 1'b1;
      end
      page_open_q <= (page_open_q | page_req) & ~page_answer;
    end
  end

  // Request handshake
  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req.req |-> !open_q);

  a_answer_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req.ack || req.err |-> open_q && !req.req);

  a_answer_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> 32'(wait_q) < AnswerMax);

  a_err_with_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req.err |-> req.ack);

  // Page handshakes
  a_one_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(page_req));

  a_page_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (page_req & page_open_q) == '0);

  a_page_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (page_answer & ~(page_open_q | page_req)) == '0);

endmodule

bind ashl_mon ashl_mon_chk u_mon_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req     (req),
    .rate_req(rate_req),
    .spy_req (spy_req),
    .play_req(play_req)
);
