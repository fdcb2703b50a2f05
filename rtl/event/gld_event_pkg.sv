// Event core types
package gld_event_pkg;

  import gld_pkg::*;

  // Free-running time
  localparam int unsigned TimeW = TimeoutW + 1;

  // Configuration copies
  localparam int unsigned Epochs = 2;

  // Applied bind request
  typedef struct packed {
    logic [ChipW-1:0] chip;
    logic [L1IdW-1:0] l1id;
    logic hit;
    logic [EntryW-1:0] entry;
    logic stale;
    logic bcid_match;
    logic slip_match;
    logic excluded;
  } gld_apply_req_t;

  // Bind outcome
  typedef struct packed {
    gld_bind_result_e result;
    logic [EntryW-1:0] entry;
    logic epoch;
  } gld_apply_rsp_t;

endpackage
