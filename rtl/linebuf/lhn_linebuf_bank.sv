// One beat bank of the line buffers. It holds beat BANK of every line in a 1R1W RAM
// with SECDED per 64-bit word, plus the byte ranks and beat poison of that beat in
// flops. A beat is ranked against what the line already holds (stage A), waits one
// cycle in the skid register while a merge reads the old beat (I), is merged over the
// corrected old data (M1), and is encoded and written (M2). Writes that have not reached
// the RAM are forwarded to younger merges and reads of the same line, so the pipe never
// stalls and the skid register is emptied every cycle.

module lhn_linebuf_bank
  import lhn_pkg::*;
  import lhn_linebuf_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic clk,
    input logic rst_n,

    // line cleared for a new owner
    input logic   clear_valid,
    input owner_t clear_line,
    input logic   flush_clear_valid,
    input owner_t flush_clear_line,
    input logic   victim_clear_valid,
    input owner_t victim_clear_line,
    // operand line cleared in the cycle before, whose flops are cleared now
    input logic   operand_clear_valid,
    input owner_t operand_clear_line,

    // lines given up: poisoned, and written to memory with every byte
    input logic [OWNERS-1:0] spoil,
    // lines written with every byte, poisoned unless every byte of the beat is dirty
    input logic [OWNERS-1:0] gaps,
    // lines written with every byte, each beat with its own poison
    input logic [OWNERS-1:0] whole,

    // memory read that ended in an error
    input logic   read_error_valid,
    input owner_t read_error_line,

    // beat to rank and write. A line copy is written whole and looks up no ranks, so
    // the lookup takes only the data-in or memory beat's line.
    input logic       apply_valid,
    input owner_t     apply_line,
    input owner_t     apply_lookup_line,
    input logic       apply_copy,
    input rank_e      apply_rank,
    input beat_mask_t apply_mask,
    input beat_data_t apply_data,
    input logic       apply_poison,
    input logic       apply_poison_force,

    // read port, a merge in the skid register takes it first. The line cache's line is
    // looked up on its own and picked by read_alc, which does not depend on its valid.
    output logic   merge_busy,
    input  logic   read_valid,
    input  owner_t read_line,
    input  owner_t read_alc_line,
    input  logic   read_alc,

    // read result, two cycles after read_valid
    output beat_data_t read_data_r2,
    output beat_mask_t read_strb_r2,
    output beat_mask_t read_mask_r2,
    output logic       read_poison_r2,
    output logic       read_written_poison_r2,

    // ECC result of the RAM read made in the cycle before
    output logic      ecc_valid_m1,
    output logic      ecc_uncorrectable_m1,
    output owner_t    ecc_line_m1,
    output word_idx_t ecc_word_m1,
    output syndrome_t ecc_syndrome_m1,

    // beat poison of every line, and lines whose every byte came from data-in
    output logic [OWNERS-1:0] line_poison,
    output logic [OWNERS-1:0] line_dirty_full
);

  localparam int RAM_ADDR_W = $clog2(OWNERS);

  localparam int RANK_W = $bits(beat_rank_t);

  // Ranks and poison, and the lines picked by the apply and read ports
  beat_rank_t                  rank_q          [OWNERS];
  logic       [    OWNERS-1:0] poison_q;
  logic       [    OWNERS-1:0] memory_poison_q;
  logic       [    OWNERS-1:0] dirty_full;
  logic       [    OWNERS-1:0] spoiled_q;
  logic       [    OWNERS-1:0] stale;
  logic       [    OWNERS-1:0] spoiled_live;
  logic       [    OWNERS-1:0] poison_live;
  logic       [    OWNERS-1:0] apply_hit;
  logic       [    OWNERS-1:0] apply_lookup_hit;
  logic       [    RANK_W-1:0] rank_apply_pick [OWNERS];
  logic       [    RANK_W-1:0] rank_apply_bits;

  // Pipeline registers
  logic                        valid_i_q;
  wr_op_t                      op_i_q;
  logic                        valid_m1_q;
  wr_op_t                      op_m1_q;
  fwd_e                        fwd_m1_q;
  logic                        valid_m2_q;
  owner_t                      line_m2_q;
  beat_data_t                  data_m2_q;
  logic                        flag_m2_q;
  beat_data_t                  data_m3_q;

  logic                        valid_r1_q;
  owner_t                      line_r1_q;
  fwd_e                        fwd_r1_q;
  word_vec_t                   word_valid_r1_q;
  beat_mask_t                  strb_r1_q;
  beat_mask_t                  mask_r1_q;
  logic                        poison_r1_q;
  logic                        late_r2_q;
  beat_data_t                  data_r2_q;
  logic                        flag_r2_q;
  beat_mask_t                  strb_r2_q;
  beat_mask_t                  mask_r2_q;
  logic                        poison_r2_q;

  // RAM
  logic                        ram_rd_en;
  logic       [RAM_ADDR_W-1:0] ram_rd_addr;
  logic       [    CODE_W-1:0] ram_rd_data;
  logic                        ram_wr_en;
  logic       [RAM_ADDR_W-1:0] ram_wr_addr;
  logic       [    CODE_W-1:0] ram_wr_data;

  // Stage A: rank the beat against the bytes held
  beat_rank_t                  rank_a;
  beat_rank_t                  rank_next_a;
  beat_mask_t                  write_mask_a;
  beat_mask_t                  keep_mask_a;
  word_vec_t                   keep_words_a;
  logic                        any_write_a;
  logic                        merge_a;
  logic                        enter_a;
  logic                        poison_a;
  logic                        memory_a;
  wr_op_t                      op_a;

  assign rank_a = apply_copy ? '{default: RANK_NONE} : beat_rank_t'(rank_apply_bits);

  for (genvar i = 0; i < BEAT_BYTES; i++) begin : gen_byte_a
    assign write_mask_a[i] = apply_mask[i] && (apply_rank >= rank_a[i]);
    assign keep_mask_a[i]  = !write_mask_a[i] && (rank_a[i] != RANK_NONE);
    assign rank_next_a[i]  = write_mask_a[i] ? apply_rank : rank_a[i];
  end

  for (genvar w = 0; w < WORDS; w++) begin : gen_word_a
    assign keep_words_a[w] = |keep_mask_a[w*WORD_BYTES+:WORD_BYTES];
  end

  assign any_write_a = |write_mask_a;
  assign merge_a = any_write_a && (|keep_mask_a);
  assign enter_a = apply_valid && any_write_a;

  // A beat that wins no byte leaves the line alone, its poison included. A payload
  // parity error poisons the beat anyway, since its mask cannot be trusted. Memory
  // poison is kept apart, because data-in bytes may still cover the whole beat.
  assign memory_a = apply_rank == RANK_MEMORY;
  assign poison_a = apply_valid &&
      (apply_poison_force || (any_write_a && apply_poison && !memory_a));

  // Beats that leave no held byte behind are written whole, without a merge read
  assign op_a = '{
          line: apply_line,
          data: apply_data,
          take_new: merge_a ? write_mask_a : '1,
          keep_words: keep_words_a,
          merge: merge_a
      };

  // Stage M1 result, needed for the poison update below
  logic flag_m1;

  // Per-line ranks and poison. The allocation clear wins over a beat landing in the
  // same cycle, because that beat can only belong to the previous owner. A line whose
  // operand clear was registered in the cycle before is stale. Its flops read as
  // cleared and are cleared unless a beat, poison or spoil of this cycle updates them
  // from that cleared state, which is what an immediate clear would have given.
  for (genvar line = 0; line < OWNERS; line++) begin : gen_line
    logic clear_hit;
    logic write_hit;
    logic rank_hit;
    logic poison_hit;
    logic memory_hit;
    logic error_hit;
    logic [BEAT_BYTES-1:0] dirty_bytes;

    assign apply_hit[line] = apply_line == owner_t'(line);
    assign apply_lookup_hit[line] = apply_lookup_line == owner_t'(line);
    assign rank_apply_pick[line] = apply_lookup_hit[line] && !stale[line] ?
        RANK_W'(rank_q[line]) : '0;

    assign stale[line] = operand_clear_valid && (operand_clear_line == owner_t'(line));
    assign clear_hit = (clear_valid && (clear_line == owner_t'(line))) ||
        (flush_clear_valid && (flush_clear_line == owner_t'(line))) ||
        (victim_clear_valid && (victim_clear_line == owner_t'(line)));
    assign write_hit = enter_a && apply_hit[line];

    // The ranks load on any applied beat of the line, because a beat that wins no byte
    // gives back the ranks it looked up. This keeps the rank OR tree off the enable.
    assign rank_hit = apply_valid && apply_hit[line];
    assign poison_hit = (poison_a && apply_hit[line])
        || (valid_m1_q && flag_m1 && (op_m1_q.line == owner_t'(line)))
        || spoil[line];
    assign memory_hit = write_hit && memory_a;
    assign error_hit = read_error_valid && (read_error_line == owner_t'(line));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        spoiled_q[line] <= 1'b0;
      end else if (clear_hit || spoil[line] || stale[line]) begin
        spoiled_q[line] <= !clear_hit && spoil[line];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rank_q[line] <= '{default: RANK_NONE};
      end else if (clear_hit) begin
        rank_q[line] <= '{default: RANK_NONE};
      end else if (rank_hit) begin
        rank_q[line] <= rank_next_a;
      end else if (stale[line]) begin
        rank_q[line] <= '{default: RANK_NONE};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        poison_q[line] <= 1'b0;
      end else if (clear_hit) begin
        poison_q[line] <= 1'b0;
      end else if (poison_hit || stale[line]) begin
        poison_q[line] <= poison_hit;
      end
    end

    // The newest memory beat supplies every byte that is not dirty, so its poison
    // replaces that of an older read of the line. A read error poisons both beats,
    // including one that arrived before the error was seen.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        memory_poison_q[line] <= 1'b0;
      end else if (clear_hit) begin
        memory_poison_q[line] <= 1'b0;
      end else if (memory_hit || error_hit) begin
        memory_poison_q[line] <= error_hit || apply_poison;
      end else if (stale[line]) begin
        memory_poison_q[line] <= 1'b0;
      end
    end

    for (genvar i = 0; i < BEAT_BYTES; i++) begin : gen_dirty
      assign dirty_bytes[i] = rank_q[line][i] >= RANK_SNOOP;
    end

    assign dirty_full[line] = &dirty_bytes && !stale[line];
  end

  assign spoiled_live = spoiled_q & ~stale;
  assign poison_live  = poison_q & ~stale;

  // Line lookups as AND-OR trees, so a line index past the last line reads as nothing
  always_comb begin
    rank_apply_bits = '0;
    for (int line = 0; line < OWNERS; line++) begin
      rank_apply_bits |= rank_apply_pick[line];
    end
  end

  // Stage I: skid register, merge read
  fwd_e fwd_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_i_q <= 1'b0;
    end else begin
      valid_i_q <= enter_a;
    end
  end

  always_ff @(posedge clk) begin
    if (enter_a) begin
      op_i_q <= op_a;
    end
  end

  // Youngest older write of the line wins
  always_comb begin
    if (valid_m1_q && (op_m1_q.line == op_i_q.line)) begin
      fwd_i = FWD_M2;
    end else if (valid_m2_q && (line_m2_q == op_i_q.line)) begin
      fwd_i = FWD_M3;
    end else begin
      fwd_i = FWD_RAM;
    end
  end

  owner_t read_line_r0;

  assign read_line_r0 = read_alc ? read_alc_line : read_line;
  assign merge_busy  = valid_i_q && op_i_q.merge;
  assign ram_rd_en   = merge_busy || read_valid;
  assign ram_rd_addr = RAM_ADDR_W'(merge_busy ? op_i_q.line : read_line_r0);

  lhn_ram_1r1w #(
      .WIDTH (CODE_W),
      .DEPTH (OWNERS),
      .RAM_ID(RAM_ID_LB_BEAT0 + BANK)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // RAM read data, corrected per word
  beat_data_t ram_data_fixed;
  word_vec_t  ram_correctable;
  word_vec_t  ram_uncorrectable;
  syndrome_t  ram_syndrome      [WORDS];

  for (genvar w = 0; w < WORDS; w++) begin : gen_word_dec
    lhn_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .data               (ram_rd_data[w*WORD_W+:WORD_W]),
        .check              (ram_rd_data[BEAT_W+w*WORD_CHECK_W+:WORD_CHECK_W]),
        .data_corrected     (ram_data_fixed[w*WORD_W+:WORD_W]),
        .syndrome           (ram_syndrome[w]),
        .error_correctable  (ram_correctable[w]),
        .error_uncorrectable(ram_uncorrectable[w])
    );
  end

  // Stage M1: merge over the old beat
  beat_data_t old_data_m1;
  beat_data_t merged_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1_q <= 1'b0;
    end else begin
      valid_m1_q <= valid_i_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i_q) begin
      op_m1_q  <= op_i_q;
      fwd_m1_q <= fwd_i;
    end
  end

  // The poison flag of an uncorrectable merge read travels with forwarded data until
  // it is in the poison flops. A write in M3 has set its flop already.
  always_comb begin
    case (fwd_m1_q)
      FWD_M2: begin
        old_data_m1 = data_m2_q;
        flag_m1     = flag_m2_q;
      end
      FWD_M3: begin
        old_data_m1 = data_m3_q;
        flag_m1     = 1'b0;
      end
      default: begin
        old_data_m1 = ram_data_fixed;
        flag_m1     = op_m1_q.merge && (|(ram_uncorrectable & op_m1_q.keep_words));
      end
    endcase
  end

  for (genvar i = 0; i < BEAT_BYTES; i++) begin : gen_byte_m1
    assign merged_m1[i*8+:8] = op_m1_q.take_new[i] ? op_m1_q.data[i*8+:8] : old_data_m1[i*8+:8];
  end

  // Stage M2: encode and write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m2_q <= 1'b0;
    end else begin
      valid_m2_q <= valid_m1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m1_q) begin
      line_m2_q <= op_m1_q.line;
      data_m2_q <= merged_m1;
      flag_m2_q <= flag_m1;
    end
  end

  logic [WORDS*WORD_CHECK_W-1:0] check_m2;

  for (genvar w = 0; w < WORDS; w++) begin : gen_word_enc
    lhn_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data (data_m2_q[w*WORD_W+:WORD_W]),
        .check(check_m2[w*WORD_CHECK_W+:WORD_CHECK_W])
    );
  end

  assign ram_wr_en   = valid_m2_q;
  assign ram_wr_addr = RAM_ADDR_W'(line_m2_q);
  assign ram_wr_data = {check_m2, data_m2_q};

  // Stage M3: written beat, kept one more cycle for forwarding
  always_ff @(posedge clk) begin
    if (valid_m2_q) begin
      data_m3_q <= data_m2_q;
    end
  end

  // Read issue. A write in the skid register reaches M2 two cycles later, which is
  // when the read result is formed, so that case is resolved late.
  fwd_e fwd_r0;

  always_comb begin
    if (valid_i_q && (op_i_q.line == read_line_r0)) begin
      fwd_r0 = FWD_LATE;
    end else if (valid_m1_q && (op_m1_q.line == read_line_r0)) begin
      fwd_r0 = FWD_M2;
    end else if (valid_m2_q && (line_m2_q == read_line_r0)) begin
      fwd_r0 = FWD_M3;
    end else begin
      fwd_r0 = FWD_RAM;
    end
  end

  // Read lookups, one for sends and W reads and one for the line cache, picked after
  // the lookup. The line cache's line comes late from its queue head, so it must not
  // wait for the port arbitration before its line decode.
  localparam int LOOKUPS = 2;

  owner_t     lookup_line          [LOOKUPS];
  word_vec_t  lookup_word_valid    [LOOKUPS];
  beat_mask_t lookup_strb          [LOOKUPS];
  beat_mask_t lookup_mask          [LOOKUPS];
  logic       lookup_poison        [LOOKUPS];
  logic       lookup_written_poison[LOOKUPS];

  assign lookup_line[0] = read_line;
  assign lookup_line[1] = read_alc_line;

  for (genvar p = 0; p < LOOKUPS; p++) begin : gen_lookup
    logic       [OWNERS-1:0] read_hit;
    logic       [RANK_W-1:0] rank_read_pick[OWNERS];
    logic       [RANK_W-1:0] rank_read_bits;
    beat_rank_t              rank_r0;
    logic                    gap_r0;
    logic                    hole_r0;

    for (genvar line = 0; line < OWNERS; line++) begin : gen_line
      assign read_hit[line] = lookup_line[p] == owner_t'(line);
      assign rank_read_pick[line] = read_hit[line] && !stale[line] ? RANK_W'(rank_q[line]) : '0;
    end

    always_comb begin
      rank_read_bits = '0;
      for (int line = 0; line < OWNERS; line++) begin
        rank_read_bits |= rank_read_pick[line];
      end
    end

    assign rank_r0 = beat_rank_t'(rank_read_bits);

    assign gap_r0  = |((gaps | whole) & read_hit);
    assign hole_r0 = |(gaps & ~dirty_full & read_hit);

    for (genvar i = 0; i < BEAT_BYTES; i++) begin : gen_byte_r0
      assign lookup_strb[p][i] = rank_r0[i] >= RANK_SNOOP || |(spoiled_live & read_hit) || gap_r0;
      assign lookup_mask[p][i] = rank_r0[i] == RANK_WRITE;
    end

    for (genvar w = 0; w < WORDS; w++) begin : gen_word_r0
      logic [WORD_BYTES-1:0] held;
      for (genvar i = 0; i < WORD_BYTES; i++) begin : gen_held
        assign held[i] = rank_r0[w*WORD_BYTES+i] != RANK_NONE;
      end
      assign lookup_word_valid[p][w] = |held;
    end

    assign lookup_poison[p] = |(line_poison & read_hit) || hole_r0;
    assign lookup_written_poison[p] = |((poison_live | (line_poison & whole)) & read_hit) ||
        hole_r0;
  end

  // Stage R1: RAM data or a forwarded beat
  beat_data_t data_r1;
  logic       flag_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1_q <= 1'b0;
    end else begin
      valid_r1_q <= read_valid;
    end
  end

  // The read tags load in every cycle without a merge read, because read_valid holds
  // the line cache's late valid. Only valid_r1_q says whether they hold a read.
  always_ff @(posedge clk) begin
    if (!merge_busy) begin
      line_r1_q       <= read_line_r0;
      fwd_r1_q        <= fwd_r0;
      word_valid_r1_q <= lookup_word_valid[read_alc];
      strb_r1_q       <= lookup_strb[read_alc];
      mask_r1_q       <= lookup_mask[read_alc];
      poison_r1_q     <= lookup_poison[read_alc];
    end
  end

  // Only words that hold bytes can poison the beat
  always_comb begin
    case (fwd_r1_q)
      FWD_M2: begin
        data_r1 = data_m2_q;
        flag_r1 = flag_m2_q;
      end
      FWD_M3: begin
        data_r1 = data_m3_q;
        flag_r1 = 1'b0;
      end
      FWD_LATE: begin
        data_r1 = ram_data_fixed;
        flag_r1 = 1'b0;
      end
      default: begin
        data_r1 = ram_data_fixed;
        flag_r1 = |(ram_uncorrectable & word_valid_r1_q);
      end
    endcase
  end

  // Stage R2: result
  always_ff @(posedge clk) begin
    if (valid_r1_q) begin
      late_r2_q   <= fwd_r1_q == FWD_LATE;
      data_r2_q   <= data_r1;
      flag_r2_q   <= flag_r1;
      strb_r2_q   <= strb_r1_q;
      mask_r2_q   <= mask_r1_q;
      poison_r2_q <= poison_r1_q;
    end
  end

  assign read_data_r2   = late_r2_q ? data_m2_q : data_r2_q;
  assign read_poison_r2 = poison_r2_q || (late_r2_q ? flag_m2_q : flag_r2_q);
  assign read_strb_r2   = strb_r2_q;
  assign read_mask_r2   = mask_r2_q;

  // Memory bytes are never strobed, so the poison of a memory write leaves out the
  // memory beat's poison. Otherwise a write of partly dirty beats would carry it or not
  // depending on whether the memory data had arrived yet.
  logic written_poison_r1_q;
  logic written_poison_r2_q;

  always_ff @(posedge clk) begin
    if (!merge_busy) begin
      written_poison_r1_q <= lookup_written_poison[read_alc];
    end
    if (valid_r1_q) begin
      written_poison_r2_q <= written_poison_r1_q;
    end
  end

  assign read_written_poison_r2 = written_poison_r2_q || (late_r2_q ? flag_m2_q : flag_r2_q);

  // ECC report, worst word first
  logic      merge_read_m1;
  logic      plain_read_r1;
  word_vec_t report_mask;
  word_vec_t correctable_words;
  word_vec_t uncorrectable_words;
  word_vec_t report_words;
  logic      report_found;
  word_vec_t report_onehot;

  assign merge_read_m1 = valid_m1_q && op_m1_q.merge && (fwd_m1_q == FWD_RAM);
  assign plain_read_r1 = valid_r1_q && (fwd_r1_q == FWD_RAM);

  always_comb begin
    if (merge_read_m1) begin
      report_mask = op_m1_q.keep_words;
    end else if (plain_read_r1) begin
      report_mask = word_valid_r1_q;
    end else begin
      report_mask = '0;
    end
  end

  assign correctable_words   = ram_correctable & report_mask;
  assign uncorrectable_words = ram_uncorrectable & report_mask;
  assign report_words        = (|uncorrectable_words) ? uncorrectable_words : correctable_words;

  lhn_ffs #(
      .N(WORDS)
  ) u_report_ffs (
      .in    (report_words),
      .found (report_found),
      .onehot(report_onehot),
      .index (ecc_word_m1)
  );

  assign ecc_valid_m1         = report_found;
  assign ecc_uncorrectable_m1 = |uncorrectable_words;
  assign ecc_line_m1          = merge_read_m1 ? op_m1_q.line : line_r1_q;
  assign ecc_syndrome_m1      = ram_syndrome[ecc_word_m1];
  assign line_poison          = (poison_q | (memory_poison_q & ~dirty_full)) & ~stale;
  assign line_dirty_full      = dirty_full;

  // The one-hot form of the pick is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  word_vec_t unused_onehot;
  assign unused_onehot = report_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
