// RAM wrapper with one read and one write port. Read data appears the cycle
// after rd_en and holds until the next read, and a read of the address being
// written returns the old word. Simulation uses the model below, which the
// testbench can corrupt through the lhn_ram_flip hook. Under LHN_RAM_MACROS,
// arrays over 4,096 bits are tiled from ASAP7 fakeregfile macros, and writes
// reach the macros one cycle late through a register that reads can bypass,
// so the macros never see a read and a write of one address together.

module lhn_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    // verilator lint_off UNUSEDPARAM
    // RAM_ID is read only by the flip hook
    parameter  int RAM_ID = 0,
    // verilator lint_on UNUSEDPARAM
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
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
    $fatal(1, "lhn_ram_1r1w needs DEPTH of at least 2");
  end

  if (USE_MACRO) begin : gen_macro
`ifdef LHN_RAM_MACROS
    // tile shape and count
    localparam int TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * TILE_WIDTH;

`ifdef LHN_RAM_FLIP_HOOK
    $fatal(1, "lhn_ram_1r1w: the flip hook needs the behavioral model, not macros");
`endif

    logic [TILE_ADDR_W-1:0] read_tile_addr;
    logic [      ROW_W-1:0] read_row;
    logic [TILE_ADDR_W-1:0] write_tile_addr;
    logic [      ROW_W-1:0] write_row;
    logic [   PADDED_W-1:0] tile_wdata;
    // Padding bits of the last column are written as zero and never read.
    // verilator lint_off UNUSEDSIGNAL
    logic [   PADDED_W-1:0] tile_rdata      [ROWS];
    // verilator lint_on UNUSEDSIGNAL
    logic                   pending_q;
    logic [     ADDR_W-1:0] pending_addr_q;
    logic [      WIDTH-1:0] pending_data_q;
    logic                   bypass;
    logic                   fresh_q;
    logic [      WIDTH-1:0] fresh_data;
    logic [      WIDTH-1:0] held_q;

    // Delayed write. pending_q loads on every clock, so it needs no reset.
    always_ff @(posedge clk) begin
      pending_q <= wr_en;
      if (wr_en) begin
        pending_addr_q <= wr_addr;
        pending_data_q <= wr_data;
      end
    end

    // A read of the word still waiting in the write register takes it from
    // there and leaves the macros idle.
    assign bypass = rd_en && pending_q && (rd_addr == pending_addr_q);

    // address split
    if (ROWS > 1) begin : gen_rows
      assign read_tile_addr  = rd_addr[TILE_ADDR_W-1:0];
      assign read_row        = ROW_W'(rd_addr[ADDR_W-1:TILE_ADDR_W]);
      assign write_tile_addr = pending_addr_q[TILE_ADDR_W-1:0];
      assign write_row       = ROW_W'(pending_addr_q[ADDR_W-1:TILE_ADDR_W]);
    end else begin : gen_one_row
      always_comb begin
        read_tile_addr              = '0;
        read_tile_addr[ADDR_W-1:0]  = rd_addr;
        write_tile_addr             = '0;
        write_tile_addr[ADDR_W-1:0] = pending_addr_q;
      end
      assign read_row  = '0;
      assign write_row = '0;
    end

    always_comb begin
      tile_wdata            = '0;
      tile_wdata[WIDTH-1:0] = pending_data_q;
    end

    // Tile array. The libraries do not give the write mask polarity, so we
    // take a 1 to write its bit, as our simulation models do.
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      logic row_read;
      logic row_write;

      assign row_read  = rd_en && !bypass && (read_row == ROW_W'(r));
      assign row_write = pending_q && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : gen_column
        if (TILE_DEPTH == 32) begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (TILE_DEPTH == 64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

    // Read data is taken from the macros only in the cycle after a read that
    // went to them, and is held in flops otherwise. A bypassed read loads the
    // waiting write data straight into the hold flops.
    always_ff @(posedge clk) begin
      fresh_q <= rd_en && !bypass;
      if (bypass) begin
        held_q <= pending_data_q;
      end else if (fresh_q) begin
        held_q <= fresh_data;
      end
    end

    // row select for the read mux
    if (ROWS > 1) begin : gen_row_mux
      logic [ROW_W-1:0] row_q;

      always_ff @(posedge clk) begin
        if (rd_en) begin
          row_q <= read_row;
        end
      end

      assign fresh_data = tile_rdata[row_q][WIDTH-1:0];
    end else begin : gen_no_row_mux
      assign fresh_data = tile_rdata[0][WIDTH-1:0];
    end

    assign rd_data = fresh_q ? fresh_data : held_q;
`endif
  end else begin : gen_model
    // one bit wider, so the compare is not constant at a power-of-two depth
    localparam logic [ADDR_W:0] LAST_ADDR = (ADDR_W + 1)'(DEPTH - 1);

    logic [WIDTH-1:0] memory[DEPTH];

    // A flipped bit is written back, so later reads see it until the word is
    // rewritten, as they would after a real upset. The write port is handled
    // last, so a write in the same cycle wins over the flip. With DEPTH not a
    // power of two the address type reaches past the last word, and such an
    // address reads zero instead of a value left to the tools.
    always_ff @(posedge clk) begin
      if (rd_en) begin : read
        if ({1'b0, rd_addr} <= LAST_ADDR) begin : read_word
`ifdef LHN_RAM_FLIP_HOOK
          // The hook is asked again after every flip it answers, so one read
          // can carry several flips (at most 64).
          automatic logic [WIDTH-1:0] word = memory[rd_addr];
          automatic int flip_bit = lhn_ram_flip(RAM_ID, int'(rd_addr), WIDTH);
          automatic int asked = 1;
          while (flip_bit >= 0 && flip_bit < WIDTH) begin
            word[flip_bit] = !word[flip_bit];
            if (asked == 64) break;
            flip_bit = lhn_ram_flip(RAM_ID, int'(rd_addr), WIDTH);
            asked++;
          end
          if (word != memory[rd_addr]) begin
            memory[rd_addr] <= word;
          end
          rd_data <= word;
`else
          rd_data <= memory[rd_addr];
`endif
        end else begin : read_outside
          rd_data <= '0;
        end
      end
      if (wr_en) begin
        memory[wr_addr] <= wr_data;
      end
    end
  end

endmodule
