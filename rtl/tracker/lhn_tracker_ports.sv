// Output ports of the tracker table: memory reads and writes, line sends, responses
// and line cache installs. Each port picks one entry round robin into its own output
// register. A send or Comp that needs a CompAck takes a line block as it is loaded,
// and the block's home ID then rides with the message in the output register.
module lhn_tracker_ports
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // entries
    // Only the fields that go out with a message matter here.
    // verilator lint_off UNUSEDSIGNAL
    input trk_request_t  request       [TRACKERS],
    // verilator lint_on UNUSEDSIGNAL
    input line_t         write_line    [TRACKERS],
    input grant_e        send_state    [TRACKERS],
    input trk_vec_t      send_poison,
    input trk_response_t response      [TRACKERS],
    input trk_vec_t      install_poison,
    input trk_vec_t      rd_req,
    input trk_vec_t      wr_req,
    input trk_vec_t      send_req,
    input trk_vec_t      rsp_req,
    input trk_vec_t      install_req,
    input trk_vec_t      block_want,

    output trk_vec_t rd_grant,
    output trk_vec_t wr_grant,
    output trk_vec_t send_grant,
    output trk_vec_t rsp_grant,
    output trk_vec_t install_grant,
    output trk_t     rsp_out_index,

    // line blocks offered to the send port (0) and the response port (1)
    input  logic   [1:0] block_offer_valid,
    input  block_t       block_offer      [2],
    output trk_vec_t     send_take,
    output trk_vec_t     rsp_take,
    output logic   [1:0] block_take,
    output trk_t         block_take_trk   [2],

    output logic     trk_axi_rd_valid,
    input  logic     axi_trk_rd_ready,
    output axi_req_t trk_axi_rd,
    output logic     trk_axi_wr_valid,
    input  logic     axi_trk_wr_ready,
    output axi_req_t trk_axi_wr,

    output logic     trk_lb_send_valid,
    input  logic     lb_trk_send_ready,
    output lb_send_t trk_lb_send,

    output logic trk_egr_rsp_valid,
    input  logic egr_trk_rsp_ready,
    output rsp_t trk_egr_rsp,

    output logic         trk_alc_install_valid,
    input  logic         alc_trk_install_ready,
    output alc_install_t trk_alc_install
);

  localparam int AXI_REQ_W = $bits(axi_req_t);
  localparam int SEND_W = $bits(lb_send_t);
  localparam int RSP_W = $bits(rsp_t);
  localparam int INSTALL_W = $bits(alc_install_t);

  logic [TRACKERS-1:0][AXI_REQ_W-1:0] rd_payload;
  logic [TRACKERS-1:0][AXI_REQ_W-1:0] wr_payload;
  logic [TRACKERS-1:0][   SEND_W-1:0] send_payload;
  logic [TRACKERS-1:0][    RSP_W-1:0] rsp_payload;
  logic [TRACKERS-1:0][INSTALL_W-1:0] install_payload;
  logic [   AXI_REQ_W-1:0]            rd_out;
  logic [   AXI_REQ_W-1:0]            wr_out;
  logic [      SEND_W-1:0]            send_out;
  logic [       RSP_W-1:0]            rsp_out;
  logic [   INSTALL_W-1:0]            install_out;
  trk_t                               send_grant_index;
  trk_t                               rsp_grant_index;
  logic                               send_block_valid_q;
  block_t                             send_block_q;
  logic                               rsp_block_valid_q;
  block_t                             rsp_block_q;

  // The indices of these ports are not needed
  // verilator lint_off UNUSEDSIGNAL
  trk_t rd_grant_index;
  trk_t rd_out_index;
  trk_t wr_grant_index;
  trk_t wr_out_index;
  trk_t send_out_index;
  trk_t install_grant_index;
  trk_t install_out_index;
  // verilator lint_on UNUSEDSIGNAL

  // Payloads
  for (genvar index = 0; index < TRACKERS; index++) begin : gen_payload
    assign rd_payload[index] = axi_req_t'{
            owner: OWNER_W'(index),
            line: request[index].line
        };
    assign wr_payload[index] = axi_req_t'{
            owner: OWNER_W'(index),
            line: write_line[index]
        };
    assign install_payload[index] = alc_install_t'{
            trk: TRK_W'(index),
            line: request[index].line,
            poison: install_poison[index] && !request[index].reduce,
            reduce: request[index].reduce
        };
    assign send_payload[index] = lb_send_t'{
            line_index: OWNER_W'(index),
            dest: request[index].src,
            txn: request[index].txn,
            home_id: OWNER_W'(index),
            grant: send_state[index],
            poison: send_poison[index]
        };
    assign rsp_payload[index] = rsp_t'{
            op: response[index].op,
            dest: request[index].src,
            txn: request[index].txn,
            home_id: OWNER_W'(index),
            status: response[index].status,
            credit_class: CLASS_READ,
            grant: response[index].grant,
            result: '0
        };
  end

  // Ports
  lhn_tracker_issue #(
      .N    (TRACKERS),
      .WIDTH(AXI_REQ_W)
  ) u_rd_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rd_req),
      .payload    (rd_payload),
      .grant      (rd_grant),
      .grant_index(rd_grant_index),
      .out_index  (rd_out_index),
      .out_valid  (trk_axi_rd_valid),
      .out_ready  (axi_trk_rd_ready),
      .out_payload(rd_out)
  );

  lhn_tracker_issue #(
      .N    (TRACKERS),
      .WIDTH(AXI_REQ_W)
  ) u_wr_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (wr_req),
      .payload    (wr_payload),
      .grant      (wr_grant),
      .grant_index(wr_grant_index),
      .out_index  (wr_out_index),
      .out_valid  (trk_axi_wr_valid),
      .out_ready  (axi_trk_wr_ready),
      .out_payload(wr_out)
  );

  lhn_tracker_issue #(
      .N    (TRACKERS),
      .WIDTH(SEND_W)
  ) u_send_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (send_req),
      .payload    (send_payload),
      .grant      (send_grant),
      .grant_index(send_grant_index),
      .out_index  (send_out_index),
      .out_valid  (trk_lb_send_valid),
      .out_ready  (lb_trk_send_ready),
      .out_payload(send_out)
  );

  lhn_tracker_issue #(
      .N    (TRACKERS),
      .WIDTH(RSP_W)
  ) u_rsp_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rsp_req),
      .payload    (rsp_payload),
      .grant      (rsp_grant),
      .grant_index(rsp_grant_index),
      .out_index  (rsp_out_index),
      .out_valid  (trk_egr_rsp_valid),
      .out_ready  (egr_trk_rsp_ready),
      .out_payload(rsp_out)
  );

  lhn_tracker_issue #(
      .N    (TRACKERS),
      .WIDTH(INSTALL_W)
  ) u_install_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (install_req),
      .payload    (install_payload),
      .grant      (install_grant),
      .grant_index(install_grant_index),
      .out_index  (install_out_index),
      .out_valid  (trk_alc_install_valid),
      .out_ready  (alc_trk_install_ready),
      .out_payload(install_out)
  );

  assign trk_axi_rd      = axi_req_t'(rd_out);
  assign trk_axi_wr      = axi_req_t'(wr_out);
  assign trk_alc_install = alc_install_t'(install_out);

  // A message that took a line block carries the block's home ID.
  always_comb begin
    trk_lb_send = lb_send_t'(send_out);
    if (send_block_valid_q) begin
      trk_lb_send.home_id = OWNER_W'(BLOCK_BASE) + OWNER_W'(send_block_q);
    end
    trk_egr_rsp = rsp_t'(rsp_out);
    if (rsp_block_valid_q) begin
      trk_egr_rsp.home_id = OWNER_W'(BLOCK_BASE) + OWNER_W'(rsp_block_q);
    end
  end

  // Line blocks
  assign send_take = (block_offer_valid[0] ? send_grant : '0) & block_want;
  assign rsp_take = (block_offer_valid[1] ? rsp_grant : '0) & block_want;
  assign block_take = {|rsp_take, |send_take};
  assign block_take_trk[0] = send_grant_index;
  assign block_take_trk[1] = rsp_grant_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_block_valid_q <= 1'b0;
      rsp_block_valid_q  <= 1'b0;
    end else begin
      if (|send_grant) send_block_valid_q <= block_take[0];
      if (|rsp_grant) rsp_block_valid_q <= block_take[1];
    end
  end

  always_ff @(posedge clk) begin
    if (block_take[0]) send_block_q <= block_offer[0];
    if (block_take[1]) rsp_block_q <= block_offer[1];
  end

endmodule
