// Data store of the atomic line cache: one 1R1W RAM per 64-bit word of the line, each
// with SECDED, addressed by slot. An operation reads and writes one word, while an
// install or a reduction writes a whole line and a flush or a reduction reads one, so
// every RAM has its own read and write enable. Operation writes win a RAM's write port,
// then reduction writes, and the install retries the words it lost in a later cycle.

module lhn_alc_data
  import lhn_pkg::*;
#(
    parameter int ROWS = ALC_LINES + 1
) (
    input logic clk,

    // one word for an operation
    input logic                     op_rd_valid,
    input logic  [$clog2(ROWS)-1:0] op_rd_row,
    input logic  [ LINE_WORD_W-1:0] op_rd_word,
    input logic                     op_wr_valid,
    input logic  [$clog2(ROWS)-1:0] op_wr_row,
    input logic  [ LINE_WORD_W-1:0] op_wr_word,
    input word_t                    op_wr_data,

    // whole line of a reduction
    input logic                     reduce_wr_valid,
    input logic  [$clog2(ROWS)-1:0] reduce_wr_row,
    input word_t [  LINE_WORDS-1:0] reduce_wr_data,

    // whole line for a flush or an install
    input  logic                     line_rd_valid,
    input  logic  [$clog2(ROWS)-1:0] line_rd_row,
    input  logic  [  LINE_WORDS-1:0] line_wr_mask,
    input  logic  [$clog2(ROWS)-1:0] line_wr_row,
    input  word_t [  LINE_WORDS-1:0] line_wr_data,
    output logic  [  LINE_WORDS-1:0] line_wr_done,

    // read results, one cycle after the read
    output word_t [LINE_WORDS-1:0] rd_data,
    output logic  [LINE_WORDS-1:0] rd_correctable,
    output logic  [LINE_WORDS-1:0] rd_uncorrectable,
    output logic  [           7:0] rd_syndrome     [LINE_WORDS]
);

  localparam int ROW_W = $clog2(ROWS);
  localparam int CHECK_W = lhn_secded_pkg::check_width(64);
  localparam int CODE_W = 64 + CHECK_W;

  for (genvar word = 0; word < LINE_WORDS; word++) begin : gen_word
    logic                op_rd_hit;
    logic                op_wr_hit;
    logic                rd_en;
    logic  [  ROW_W-1:0] rd_addr;
    logic  [ CODE_W-1:0] rd_code;
    logic                wr_en;
    logic  [  ROW_W-1:0] wr_addr;
    word_t               wr_word;
    logic  [CHECK_W-1:0] wr_check;
    logic  [CHECK_W-1:0] syndrome;

    assign op_rd_hit = op_rd_valid && op_rd_word == LINE_WORD_W'(word);
    assign op_wr_hit = op_wr_valid && op_wr_word == LINE_WORD_W'(word);

    // Port selection
    assign rd_en = line_rd_valid || op_rd_hit;
    assign rd_addr = line_rd_valid ? line_rd_row : op_rd_row;
    assign wr_en = op_wr_hit || reduce_wr_valid || line_wr_mask[word];
    assign wr_addr = op_wr_hit ? op_wr_row : reduce_wr_valid ? reduce_wr_row : line_wr_row;
    assign wr_word = op_wr_hit ? op_wr_data : reduce_wr_valid ? reduce_wr_data[word] :
        line_wr_data[word];
    assign line_wr_done[word] = line_wr_mask[word] && !op_wr_hit && !reduce_wr_valid;

    lhn_secded_enc #(
        .DATA_W(64)
    ) u_enc (
        .data (wr_word),
        .check(wr_check)
    );

    lhn_ram_1r1w #(
        .WIDTH (CODE_W),
        .DEPTH (ROWS),
        .RAM_ID(RAM_ID_ALC_WORD0 + word)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_code),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data({wr_check, wr_word})
    );

    lhn_secded_dec #(
        .DATA_W(64)
    ) u_dec (
        .data               (rd_code[63:0]),
        .check              (rd_code[CODE_W-1:64]),
        .data_corrected     (rd_data[word]),
        .syndrome           (syndrome),
        .error_correctable  (rd_correctable[word]),
        .error_uncorrectable(rd_uncorrectable[word])
    );

    assign rd_syndrome[word] = 8'(syndrome);
  end

endmodule
