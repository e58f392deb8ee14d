// Constants and states local to the calendar wheel.
package atr_wheel_pkg;

  // TIMING
  // Cycles from a slot claim to its first node being poppable. A slot is claimed this many
  // cycles before it ends, so its nodes are never poppable before their due time.
  localparam int unsigned XferLead = 3;
  localparam int unsigned FineGuard = 1;  // fine slots kept empty behind the transfer pointer
  localparam int unsigned CoarseGuard = 2;  // coarse clamp distance short of the horizon

  // FREE LIST
  localparam int unsigned FreeBanks = 4;
  localparam int unsigned FreeSources = 3;  // pop, transfer drop, cascade drop

  typedef enum logic [1:0] {
    WalkIdle  = 2'd0,
    WalkHeads = 2'd1,
    WalkNext  = 2'd2,
    WalkLast  = 2'd3
  } walk_state_e;

  typedef enum logic [1:0] {
    InsReady  = 2'd0,
    InsFine   = 2'd1,
    InsCoarse = 2'd2
  } ins_kind_e;

endpackage
