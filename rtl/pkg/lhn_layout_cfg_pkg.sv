// Build configuration: layout (lhn36 at reduced size)
// Every build names its package lhn_cfg_pkg, so the file list alone picks the build.
/* verilator lint_off DECLFILENAME */
package lhn_cfg_pkg;
/* verilator lint_on DECLFILENAME */

  // agents and presence
  localparam int AGENTS = 36;
  localparam int AGENT_W = 6;
  localparam bit PRESENCE_POINTERS = 1'b0;
  localparam int PRESENCE_W = 36;

  // directory
  localparam int SETS = 256;
  localparam int SET_W = 8;

  // trackers
  localparam int TRACKERS = 16;
  localparam int TRK_W = 4;
  localparam int WB_RESERVE = 8;
  localparam int VICTIMS = 8;
  // line blocks: CompAck waits taken over from retiring trackers
  localparam int LINE_BLOCKS = 8;
  localparam int OWNER_W = 5;

  // request transaction IDs
  localparam int TXN_W = 8;

  // fabric credits loaded at reset
  localparam int RSP_CREDITS = 8;
  localparam int SNP_CREDITS = 8;
  localparam int DOUT_CREDITS = 8;

endpackage
