// Receive path types
package gld_rx_pkg;

  import gld_pkg::*;

  localparam int unsigned SlotW = RegionAddrW + HitMapW;
  localparam int unsigned CarryMaxW = RecordMaxW - 1;
  localparam int unsigned UnpackW = CarryMaxW + PayloadW;
  localparam int unsigned UnpackCountW = $clog2(UnpackW + 1);

  // Control block fields
  localparam int unsigned TypeLsb = 0;
  localparam int unsigned BlockTypeW = $bits(gld_block_type_e);
  localparam int unsigned HeaderTagLsb = 8;
  localparam int unsigned HeaderBcidLsb = 16;
  localparam int unsigned TrailerCountLsb = 8;
  localparam int unsigned TrailerTagLsb = 24;
  localparam int unsigned TrailerCrcLsb = 32;
  localparam int unsigned TrailerCrcW = 32;
  localparam int unsigned ReadbackAddrLsb = 8;
  localparam int unsigned ReadbackDataLsb = 32;

  // Unpacker work orders
  typedef enum logic [2:0] {
    CmdHeader      = 3'd0,
    CmdData        = 3'd1,
    CmdTrailer     = 3'd2,
    CmdClose       = 3'd3,
    CmdLossTrailer = 3'd4
  } gld_rx_cmd_e;

  typedef struct packed {
    gld_rx_cmd_e kind;
    logic close_open;
    logic lost_open;
    logic check_ok;
    logic tag_match;
    logic lock_loss;
    logic [PayloadW-1:0] payload;
  } gld_rx_cmd_t;

endpackage
