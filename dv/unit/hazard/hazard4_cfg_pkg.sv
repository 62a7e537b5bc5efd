// Build configuration: hazard unit bench at four trackers, with the victim entries and
// line blocks of lhn36, so a chain link is wider than a tracker index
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
  localparam int TRACKERS = 4;
  localparam int TRK_W = 2;
  localparam int WB_RESERVE = 2;
  localparam int VICTIMS = 8;
  localparam int LINE_BLOCKS = 16;
  localparam int OWNER_W = 4;

  // request transaction IDs
  localparam int TXN_W = 8;

  // fabric credits loaded at reset
  localparam int RSP_CREDITS = 8;
  localparam int SNP_CREDITS = 8;
  localparam int DOUT_CREDITS = 8;

endpackage
