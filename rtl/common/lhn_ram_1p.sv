// One-port RAM wrapper without write mask. Read data appears the cycle after
// a read and holds until the next read. Simulation uses the model below, which
// the testbench can corrupt through the lhn_ram_flip hook. Under
// LHN_RAM_MACROS, arrays over 4,096 bits belong in platform macros, and as no
// macro is mapped here yet such a build stops at elaboration.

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
    // We stop here rather than fall back to flops, because a quiet fallback
    // would pass synthesis with the wrong area and timing.
    $fatal(1, "lhn_ram_1p has no macro mapping for %0d x %0d", DEPTH, WIDTH);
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
        automatic int flip_bit = lhn_ram_flip(RAM_ID, int'(addr), WIDTH);
        automatic logic [WIDTH-1:0] word = memory[addr];
        if (flip_bit >= 0 && flip_bit < WIDTH) begin
          word[flip_bit] = !word[flip_bit];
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
