// One-port RAM wrapper without write mask. Read data appears the cycle after
// a read and holds until the next read. Simulation uses the model below, which
// the testbench can corrupt through the lhn_ram_flip hook. Under
// LHN_RAM_MACROS, arrays over 4,096 bits are tiled from ASAP7 fakeram7 macros,
// 64 rows deep for arrays of up to 64 rows and 256x256 above. The wrapper
// keeps its own copy of the last read, so the contract does not depend on what
// the macro outputs do between reads.

module lhn_ram_1p #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    // verilator lint_off UNUSEDPARAM
    // RAM_ID is read only by the flip hook
    parameter  int RAM_ID = 0,
    // verilator lint_on UNUSEDPARAM
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef LHN_RAM_MACROS
  localparam int MACRO_THRESHOLD_BITS = 4096;
  localparam bit USE_MACRO = WIDTH * DEPTH > MACRO_THRESHOLD_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

`ifdef LHN_RAM_FLIP_HOOK
  import "DPI-C" function int lhn_ram_flip(
    input int ram_id,
    input int addr,
    input int width
  );
`endif

  if (DEPTH < 2) begin : gen_depth_check
    $fatal(1, "lhn_ram_1p needs DEPTH of at least 2");
  end

  if (USE_MACRO) begin : gen_macro
`ifdef LHN_RAM_MACROS
    // Tile shape and count. With 64-row tiles the last column takes the
    // narrowest macro that holds the bits left over (21, 25, 28 or 256 wide).
    localparam int TILE_DEPTH = (DEPTH <= 64) ? 64 : 256;
    localparam int TILE_WIDTH = 256;
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int LAST_BITS = WIDTH - (COLUMNS - 1) * TILE_WIDTH;
    localparam int LAST_WIDTH = (TILE_DEPTH != 64) ? TILE_WIDTH :
        (LAST_BITS <= 21) ? 21 : (LAST_BITS <= 25) ? 25 : (LAST_BITS <= 28) ? 28 : TILE_WIDTH;
    localparam int PADDED_W = (COLUMNS - 1) * TILE_WIDTH + LAST_WIDTH;

`ifdef LHN_RAM_FLIP_HOOK
    $fatal(1, "lhn_ram_1p: the flip hook needs the behavioral model, not macros");
`endif

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row;
    logic [   PADDED_W-1:0] tile_wdata;
    // Padding bits of the last column are written as zero and never read.
    // verilator lint_off UNUSEDSIGNAL
    logic [   PADDED_W-1:0] tile_rdata [ROWS];
    // verilator lint_on UNUSEDSIGNAL
    logic                   read;
    logic                   fresh_q;
    logic [      WIDTH-1:0] fresh_data;
    logic [      WIDTH-1:0] held_q;

    // address split
    if (ROWS > 1) begin : gen_rows
      assign tile_addr = addr[TILE_ADDR_W-1:0];
      assign row       = ROW_W'(addr[ADDR_W-1:TILE_ADDR_W]);
    end else begin : gen_one_row
      always_comb begin
        tile_addr             = '0;
        tile_addr[ADDR_W-1:0] = addr;
      end
      assign row = '0;
    end

    assign read = en && !we;

    always_comb begin
      tile_wdata            = '0;
      tile_wdata[WIDTH-1:0] = wdata;
    end

    // tile array
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      logic row_en;

      assign row_en = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : gen_column
        localparam int COLUMN_W = (c == COLUMNS - 1) ? LAST_WIDTH : TILE_WIDTH;
        localparam int LOW = c * TILE_WIDTH;

        if (TILE_DEPTH == 256) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[LOW+:COLUMN_W]),
              .rd_out (tile_rdata[r][LOW+:COLUMN_W])
          );
        end else if (COLUMN_W == 256) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[LOW+:COLUMN_W]),
              .rd_out (tile_rdata[r][LOW+:COLUMN_W])
          );
        end else if (COLUMN_W == 28) begin : gen_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[LOW+:COLUMN_W]),
              .rd_out (tile_rdata[r][LOW+:COLUMN_W])
          );
        end else if (COLUMN_W == 25) begin : gen_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[LOW+:COLUMN_W]),
              .rd_out (tile_rdata[r][LOW+:COLUMN_W])
          );
        end else begin : gen_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[LOW+:COLUMN_W]),
              .rd_out (tile_rdata[r][LOW+:COLUMN_W])
          );
        end
      end
    end

    // Read data is taken from the macros only in the cycle after a read and
    // held in flops afterwards, because the macros give no promise about
    // their outputs after a write or an idle cycle. fresh_q loads on every
    // clock, so it needs no reset.
    always_ff @(posedge clk) begin
      fresh_q <= read;
      if (fresh_q) begin
        held_q <= fresh_data;
      end
    end

    // row select for the read mux
    if (ROWS > 1) begin : gen_row_mux
      logic [ROW_W-1:0] row_q;

      always_ff @(posedge clk) begin
        if (read) begin
          row_q <= row;
        end
      end

      assign fresh_data = tile_rdata[row_q][WIDTH-1:0];
    end else begin : gen_no_row_mux
      assign fresh_data = tile_rdata[0][WIDTH-1:0];
    end

    assign rdata = fresh_q ? fresh_data : held_q;
`endif
  end else begin : gen_model
    logic [WIDTH-1:0] memory[DEPTH];

    // A flipped bit is written back, so later reads see it until the word is
    // rewritten, as they would after a real upset.
    always_ff @(posedge clk) begin
      if (en && we) begin
        memory[addr] <= wdata;
      end
      if (en && !we) begin : read
`ifdef LHN_RAM_FLIP_HOOK
        // The hook is asked again after every flip it answers, so one read
        // can carry several flips (at most 64).
        automatic logic [WIDTH-1:0] word = memory[addr];
        automatic int flip_bit = lhn_ram_flip(RAM_ID, int'(addr), WIDTH);
        automatic int asked = 1;
        while (flip_bit >= 0 && flip_bit < WIDTH) begin
          word[flip_bit] = !word[flip_bit];
          if (asked == 64) break;
          flip_bit = lhn_ram_flip(RAM_ID, int'(addr), WIDTH);
          asked++;
        end
        if (word != memory[addr]) begin
          memory[addr] <= word;
        end
        rdata <= word;
`else
        rdata <= memory[addr];
`endif
      end
    end
  end

endmodule
