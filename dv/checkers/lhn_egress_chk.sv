// Egress rules: credits as seen at the fabric ports, parity, back-to-back data
// beats, and the round-robin starvation bound of every channel. The bound is
// counted in message starts by other sources while a source has a message
// waiting, and it may not exceed the number of other sources.

module lhn_egress_chk
  import lhn_pkg::*;
#(
    localparam int CHANNELS    = 3,
    localparam int MAX_SOURCES = 4
) (
    input logic clk,
    input logic rst_n,

    input logic  [ RSP_SOURCES-1:0] src_egr_rsp_valid,
    input logic  [ RSP_SOURCES-1:0] egr_src_rsp_ready,
    input rsp_t  [ RSP_SOURCES-1:0] src_egr_rsp,
    input logic  [ SNP_SOURCES-1:0] src_egr_snp_valid,
    input logic  [ SNP_SOURCES-1:0] egr_src_snp_ready,
    input snp_t  [ SNP_SOURCES-1:0] src_egr_snp,
    input logic  [DOUT_SOURCES-1:0] src_egr_dout_valid,
    input logic  [DOUT_SOURCES-1:0] egr_src_dout_ready,
    input dout_t [DOUT_SOURCES-1:0] src_egr_dout,

    input logic      rsp_valid,
    input rsp_msg_t  rsp_msg,
    input logic      rsp_credit_return,
    input logic      snp_valid,
    input snp_msg_t  snp_msg,
    input logic      snp_credit_return,
    input logic      dout_valid,
    input dout_msg_t dout_msg,
    input logic      dout_credit_return,

    // arbitration inside each channel
    input logic [ RSP_SOURCES-1:0] rsp_candidate,
    input logic [ RSP_SOURCES-1:0] rsp_grant,
    input logic                    rsp_locked,
    input logic [ SNP_SOURCES-1:0] snp_candidate,
    input logic [ SNP_SOURCES-1:0] snp_grant,
    input logic                    snp_locked,
    input logic [DOUT_SOURCES-1:0] dout_candidate,
    input logic [DOUT_SOURCES-1:0] dout_grant,
    input logic                    dout_locked
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  localparam int RSP = 0;
  localparam int SNP = 1;
  localparam int DOUT = 2;

  function automatic int channel_sources(int channel);
    case (channel)
      RSP: return RSP_SOURCES;
      SNP: return SNP_SOURCES;
      default: return DOUT_SOURCES;
    endcase
  endfunction

  function automatic int channel_credits(int channel);
    case (channel)
      RSP: return lhn_cfg_pkg::RSP_CREDITS;
      SNP: return lhn_cfg_pkg::SNP_CREDITS;
      default: return lhn_cfg_pkg::DOUT_CREDITS;
    endcase
  endfunction

  if (RSP_SOURCES > MAX_SOURCES || SNP_SOURCES > MAX_SOURCES || DOUT_SOURCES > MAX_SOURCES)
  begin : gen_size_check
    $error("lhn_egress_chk: raise MAX_SOURCES");
  end

  logic [   CHANNELS-1:0] out_valid;
  logic [   CHANNELS-1:0] credit_return;
  logic [   CHANNELS-1:0] locked;
  logic [MAX_SOURCES-1:0] candidate     [CHANNELS];
  logic [MAX_SOURCES-1:0] grant         [CHANNELS];

  assign out_valid       = {dout_valid, snp_valid, rsp_valid};
  assign credit_return   = {dout_credit_return, snp_credit_return, rsp_credit_return};
  assign locked          = {dout_locked, snp_locked, rsp_locked};
  assign candidate[RSP]  = MAX_SOURCES'(rsp_candidate);
  assign candidate[SNP]  = MAX_SOURCES'(snp_candidate);
  assign candidate[DOUT] = MAX_SOURCES'(dout_candidate);
  assign grant[RSP]      = MAX_SOURCES'(rsp_grant);
  assign grant[SNP]      = MAX_SOURCES'(snp_grant);
  assign grant[DOUT]     = MAX_SOURCES'(dout_grant);

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_channel
    localparam int SOURCES = channel_sources(channel);
    localparam int CREDITS = channel_credits(channel);

    int   credits_q;
    logic start;

    // Credits seen at the ports
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credits_q <= CREDITS;
      end else begin
        credits_q <= credits_q + int'(credit_return[channel]) - int'(out_valid[channel]);
      end
    end

    no_send_without_credit :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[channel] |-> credits_q >= 1)
    else $error("egress: channel %0d sent with %0d credits", channel, credits_q);

    credits_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) credits_q >= 0 && credits_q <= CREDITS)
    else $error("egress: channel %0d holds %0d credits", channel, credits_q);

    // Starvation bound
    assign start = (grant[channel] != '0) && !locked[channel];

    for (genvar source = 0; source < SOURCES; source++) begin : gen_source
      int passed_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          passed_q <= 0;
        end else if (!candidate[channel][source] || grant[channel][source]) begin
          passed_q <= 0;
        end else if (start) begin
          passed_q <= passed_q + 1;
        end
      end

      starvation_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
        candidate[channel][source] && start && !grant[channel][source] |-> passed_q < SOURCES - 1)
      else
        $error(
            "egress: channel %0d source %0d passed over %0d times", channel, source, passed_q + 1
        );
    end
  end

  // Parity
  rsp_parity :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp_msg.parity == ^rsp_msg.rsp)
  else $error("egress: response parity");

  snp_parity :
  assert property (@(posedge clk) disable iff (!rst_n) snp_valid |-> snp_msg.parity == ^snp_msg.snp)
  else $error("egress: snoop parity");

  dout_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
    dout_valid |-> dout_msg.header_parity == dout_header_parity(
      dout_msg.dout
  ) && dout_msg.payload_parity == dout_payload_parity(
      dout_msg.dout
  ))
  else $error("egress: data-out parity");

  // Data-out beats back to back, with credit for both at the start
  dout_beat1_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    dout_valid && dout_msg.dout.beat == 1'b0 |=>
      dout_valid && dout_msg.dout.beat == 1'b1 &&
      dout_msg.dout.dest == $past(
      dout_msg.dout.dest
  ) && dout_msg.dout.txn == $past(
      dout_msg.dout.txn
  ) && dout_msg.dout.home_id == $past(
      dout_msg.dout.home_id
  ) && dout_msg.dout.grant == $past(
      dout_msg.dout.grant
  ))
  else $error("egress: data-out beat 1 did not follow beat 0");

  dout_beat1_after_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    dout_valid && dout_msg.dout.beat == 1'b1 |-> $past(
      dout_valid && dout_msg.dout.beat == 1'b0
  ))
  else $error("egress: data-out beat 1 without beat 0");

  dout_two_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
    dout_valid && dout_msg.dout.beat == 1'b0 |-> gen_channel[DOUT].credits_q >= 2)
  else $error("egress: data-out message started with one credit");

  // Source handshakes
  for (genvar source = 0; source < RSP_SOURCES; source++) begin : gen_rsp_source
    lhn_handshake_chk #(
        .WIDTH($bits(rsp_t))
    ) handshake (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(src_egr_rsp_valid[source]),
        .ready(egr_src_rsp_ready[source]),
        .data (src_egr_rsp[source])
    );
  end

  for (genvar source = 0; source < SNP_SOURCES; source++) begin : gen_snp_source
    lhn_handshake_chk #(
        .WIDTH($bits(snp_t))
    ) handshake (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(src_egr_snp_valid[source]),
        .ready(egr_src_snp_ready[source]),
        .data (src_egr_snp[source])
    );
  end

  for (genvar source = 0; source < DOUT_SOURCES; source++) begin : gen_dout_source
    lhn_handshake_chk #(
        .WIDTH($bits(dout_t))
    ) handshake (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(src_egr_dout_valid[source]),
        .ready(egr_src_dout_ready[source]),
        .data (src_egr_dout[source])
    );
  end

  // A message holds the channel, so its source must offer the second beat at once.
  dout_beat1_offered :
  assert property (@(posedge clk) disable iff (!rst_n) dout_locked |-> dout_grant != '0)
  else $error("egress: data-out source late with beat 1");

endmodule
