// Write data checks of the tracker table. The header of each data-in beat is
// registered and checked in the next cycle against the entry it names, which takes the
// beat only while it waits for write data from that requester and still misses that
// beat. Reduction operand checks are taken at the port, so only flags are kept.
module lhn_tracker_din
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       din_fire,
    input din_msg_t   din_msg,
    input agent_vec_t quarantine,

    // Only the source and the element size matter here.
    // verilator lint_off UNUSEDSIGNAL
    input trk_request_t             request   [TRACKERS],
    // verilator lint_on UNUSEDSIGNAL
    input trk_vec_t                 data_wait,
    input logic         [BEATS-1:0] beats_open[TRACKERS],

    output logic        write,
    output din_header_t header,
    output trk_vec_t    accept,
    output trk_vec_t    data_done,
    output trk_vec_t    beat_partial,
    output trk_vec_t    beat_poison
);

  logic                    valid_q;
  din_header_t             header_q;
  trk_vec_t                owner_hit;
  logic [BEAT_BYTES/4-1:0] word_whole;
  logic [BEAT_BYTES/8-1:0] double_whole;

  // Header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= din_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (din_fire) begin
      header_q.kind      <= din_msg.din.kind;
      header_q.src       <= din_msg.din.src;
      header_q.owner     <= din_msg.din.owner;
      header_q.beat      <= din_msg.din.beat;
      header_q.parity_ok <= din_msg.header_parity == din_header_parity(din_msg.din);
    end
  end

  // Beats of quarantined agents are dropped and counted.
  always_ff @(posedge clk) begin
    if (din_fire) begin
      header_q.attempt     <= din_msg.din.attempt;
      header_q.quarantined <= agent_in(quarantine, din_msg.din.src);
    end
  end

  // Reduction operand checks
  // A beat with bad payload parity is poisoned by the line buffer, so it counts as
  // poisoned here too, whatever its mask says.
  for (genvar word = 0; word < BEAT_BYTES / 4; word++) begin : gen_word_mask
    assign word_whole[word] = din_msg.din.mask[4*word+:4] inside {4'h0, 4'hf};
  end

  for (genvar double = 0; double < BEAT_BYTES / 8; double++) begin : gen_double_mask
    assign double_whole[double] = din_msg.din.mask[8*double+:8] inside {8'h00, 8'hff};
  end

  always_ff @(posedge clk) begin
    if (din_fire) begin
      header_q.poison        <= din_msg.din.poison;
      header_q.payload_ok    <= din_msg.payload_parity == din_payload_parity(din_msg.din);
      header_q.whole_words   <= &word_whole;
      header_q.whole_doubles <= &double_whole;
    end
  end

  // Entry checks
  assign write     = valid_q && header_q.kind == DIN_WRITE;
  assign header    = header_q;
  assign owner_hit = owner_tracker(header_q.owner);

  for (genvar index = 0; index < TRACKERS; index++) begin : gen_check
    assign accept[index] = write && header_q.parity_ok && !header_q.quarantined &&
        owner_hit[index] && data_wait[index] && request[index].src == header_q.src &&
        beats_open[index][header_q.beat];
    assign data_done[index] = accept[index] && header_q.beat;
    assign beat_partial[index] = header_q.payload_ok &&
        !(request[index].size64 ? header_q.whole_doubles : header_q.whole_words);
    assign beat_poison[index] = header_q.poison || !header_q.payload_ok;
  end

endmodule
