// Event core internal formats, matcher to table
package gld_event_pkg;

  import gld_pkg::*;

  // Free-running time, one bit wider than the timeout
  localparam int unsigned TimeW = TimeoutW + 1;

  // Bind request as the table applies it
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

  // Merged outcome of one applied request
  typedef struct packed {
    gld_bind_result_e result;
    logic [EntryW-1:0] entry;
    logic epoch;
  } gld_apply_rsp_t;

endpackage
