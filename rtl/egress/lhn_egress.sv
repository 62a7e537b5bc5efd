// Egress arbitration for the response, snoop and data-out channels. Parity is
// added to each source's message on the way in, and every channel then runs its
// own credit counter and round robin with registered outputs. Data-out messages
// are two beats and leave back to back.

module lhn_egress
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [RSP_SOURCES-1:0] src_egr_rsp_valid,
    output logic [RSP_SOURCES-1:0] egr_src_rsp_ready,
    input  rsp_t [RSP_SOURCES-1:0] src_egr_rsp,

    input  logic [SNP_SOURCES-1:0] src_egr_snp_valid,
    output logic [SNP_SOURCES-1:0] egr_src_snp_ready,
    input  snp_t [SNP_SOURCES-1:0] src_egr_snp,

    input  logic  [DOUT_SOURCES-1:0] src_egr_dout_valid,
    output logic  [DOUT_SOURCES-1:0] egr_src_dout_ready,
    input  dout_t [DOUT_SOURCES-1:0] src_egr_dout,

    output logic     rsp_valid,
    output rsp_msg_t rsp_msg,
    input  logic     rsp_credit_return,

    output logic     snp_valid,
    output snp_msg_t snp_msg,
    input  logic     snp_credit_return,

    output logic      dout_valid,
    output dout_msg_t dout_msg,
    input  logic      dout_credit_return
);

  rsp_msg_t  [ RSP_SOURCES-1:0] rsp_source_msg;
  snp_msg_t  [ SNP_SOURCES-1:0] snp_source_msg;
  dout_msg_t [DOUT_SOURCES-1:0] dout_source_msg;

  // Parity
  for (genvar source = 0; source < RSP_SOURCES; source++) begin : gen_rsp_parity
    assign rsp_source_msg[source] = '{parity: ^src_egr_rsp[source], rsp: src_egr_rsp[source]};
  end

  for (genvar source = 0; source < SNP_SOURCES; source++) begin : gen_snp_parity
    assign snp_source_msg[source] = '{parity: ^src_egr_snp[source], snp: src_egr_snp[source]};
  end

  for (genvar source = 0; source < DOUT_SOURCES; source++) begin : gen_dout_parity
    assign dout_source_msg[source] = '{
            header_parity: dout_header_parity(src_egr_dout[source]),
            payload_parity: dout_payload_parity(src_egr_dout[source]),
            dout: src_egr_dout[source]
        };
  end

  // Channels
  lhn_egress_channel #(
      .SOURCES      (RSP_SOURCES),
      .WIDTH        ($bits(rsp_msg_t)),
      .CREDITS      (lhn_cfg_pkg::RSP_CREDITS),
      .MESSAGE_BEATS(1)
  ) u_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_valid    (src_egr_rsp_valid),
      .src_ready    (egr_src_rsp_ready),
      .src_message  (rsp_source_msg),
      .out_valid    (rsp_valid),
      .out_message  (rsp_msg),
      .credit_return(rsp_credit_return)
  );

  lhn_egress_channel #(
      .SOURCES      (SNP_SOURCES),
      .WIDTH        ($bits(snp_msg_t)),
      .CREDITS      (lhn_cfg_pkg::SNP_CREDITS),
      .MESSAGE_BEATS(1)
  ) u_snp (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_valid    (src_egr_snp_valid),
      .src_ready    (egr_src_snp_ready),
      .src_message  (snp_source_msg),
      .out_valid    (snp_valid),
      .out_message  (snp_msg),
      .credit_return(snp_credit_return)
  );

  lhn_egress_channel #(
      .SOURCES      (DOUT_SOURCES),
      .WIDTH        ($bits(dout_msg_t)),
      .CREDITS      (lhn_cfg_pkg::DOUT_CREDITS),
      .MESSAGE_BEATS(BEATS)
  ) u_dout (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_valid    (src_egr_dout_valid),
      .src_ready    (egr_src_dout_ready),
      .src_message  (dout_source_msg),
      .out_valid    (dout_valid),
      .out_message  (dout_msg),
      .credit_return(dout_credit_return)
  );

endmodule
