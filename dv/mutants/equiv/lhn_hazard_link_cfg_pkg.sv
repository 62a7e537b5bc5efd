// Build configuration: hazard unit with trackers, victim entries and line blocks of one
// index width, so that the chain link width takes its victim-or-block branch
/* verilator lint_off DECLFILENAME */
package lhn_cfg_pkg;
/* verilator lint_on DECLFILENAME */

  // agents and presence
  localparam int AGENTS = 3;
  localparam int AGENT_W = 2;
  localparam bit PRESENCE_POINTERS = 1'b0;
  localparam int PRESENCE_W = 3;

  // directory
  localparam int SETS = 8;
  localparam int SET_W = 3;

  // trackers, victim entries and line blocks
  localparam int TRACKERS = 4;
  localparam int TRK_W = 2;
  localparam int WB_RESERVE = 1;
  localparam int VICTIMS = 4;
  localparam int LINE_BLOCKS = 4;
  localparam int OWNER_W = 5;

  // request transaction IDs
  localparam int TXN_W = 2;

  // fabric credits loaded at reset
  localparam int RSP_CREDITS = 2;
  localparam int SNP_CREDITS = 2;
  localparam int DOUT_CREDITS = 2;

endpackage
