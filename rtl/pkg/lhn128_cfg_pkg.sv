// Build configuration: lhn128
// Every build names its package lhn_cfg_pkg, so the file list alone picks the build.
/* verilator lint_off DECLFILENAME */
package lhn_cfg_pkg;
/* verilator lint_on DECLFILENAME */

  // agents and presence
  localparam int AGENTS = 128;
  localparam int AGENT_W = 7;
  localparam bit PRESENCE_POINTERS = 1'b1;
  // four 7-bit pointers with valid bits, or a 16-bit group vector, plus the mode bit
  localparam int PRESENCE_W = 33;

  // directory
  localparam int SETS = 2048;
  localparam int SET_W = 11;

  // trackers
  localparam int TRACKERS = 64;
  localparam int TRK_W = 6;
  localparam int WB_RESERVE = 8;
  localparam int VICTIMS = 8;
  // line blocks: CompAck waits taken over from retiring trackers
  localparam int LINE_BLOCKS = 16;
  localparam int OWNER_W = 7;

  // request transaction IDs
  localparam int TXN_W = 8;

  // fabric credits loaded at reset
  localparam int RSP_CREDITS = 8;
  localparam int SNP_CREDITS = 8;
  localparam int DOUT_CREDITS = 8;

endpackage
