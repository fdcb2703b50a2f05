// Buffer port arbiter checker: one access a cycle, the frame's owned slots and the waits
module gld_buf_arbiter_props
  import gld_pkg::*;
  import gld_buf_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic           [NumUplinks-1:0]               reader_request,
    input logic           [NumUplinks-1:0][BufAddrW-1:0] reader_address,
    input logic           [NumUplinks-1:0]               reader_grant,
    input logic           [  NumChips-1:0]               writer_valid,
    input logic           [  NumChips-1:0]               writer_urgent,
    input gld_buf_write_t [  NumChips-1:0]               writer_write,
    input logic           [  NumChips-1:0]               writer_grant,
    input logic                                          ram_enable,
    input logic                                          ram_write,
    input logic           [  BufAddrW-1:0]               ram_address,
    input logic           [  BufWordW-1:0]               ram_write_data,
    input logic                                          ram_write_full
);

  // Longest run of cycles in which a requester asks and is not granted
  localparam int unsigned ReaderWait = 3;
  localparam int unsigned WriterWait = 7;

  // Frame
  logic [2:0] frame;
  logic frame_writer;
  logic [UplinkW-1:0] frame_reader;
  logic [ChipW-1:0] frame_chip;
  logic owner_asks;
  logic owner_granted;

  // Waits
  logic [NumUplinks-1:0][1:0] reader_wait;
  logic [NumChips-1:0][2:0] writer_wait;
  logic [NumUplinks-1:0] reader_waiting;
  logic [NumChips-1:0] writer_waiting;

  // Grant and port
  logic [NumChips-1:0] urgent_request;
  logic any_request;
  logic any_grant;
  logic one_grant;
  logic grant_asked;
  logic spare_used;
  logic urgent_first;
  logic port_follows;
  logic reader_bound;
  logic writer_bound;
  logic [ChipW-1:0] granted_chip;
  logic [UplinkW-1:0] granted_reader;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame <= '0;
    end else begin
      frame <= frame + 1'b1;
    end
  end

  // Even slots go to the readers in turn, odd slots to the writers in order
  assign frame_writer = frame[0];
  assign frame_reader = frame[1];
  assign frame_chip = frame[2:1];
  assign owner_asks = frame_writer ? writer_valid[frame_chip] : reader_request[frame_reader];
  assign owner_granted = frame_writer ? writer_grant[frame_chip] : reader_grant[frame_reader];

  assign reader_waiting = reader_request & ~reader_grant;
  assign writer_waiting = writer_valid & ~writer_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_wait <= '0;
      writer_wait <= '0;
    end else begin
      for (int unsigned uplink = 0; uplink < NumUplinks; uplink++) begin
        if (!reader_waiting[uplink]) begin
          reader_wait[uplink] <= '0;
        end else if (reader_wait[uplink] != '1) begin
          reader_wait[uplink] <= reader_wait[uplink] + 1'b1;
        end
      end
      for (int unsigned chip = 0; chip < NumChips; chip++) begin
        if (!writer_waiting[chip]) begin
          writer_wait[chip] <= '0;
        end else if (writer_wait[chip] != '1) begin
          writer_wait[chip] <= writer_wait[chip] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    granted_chip = '0;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      if (writer_grant[chip]) granted_chip = ChipW'(chip);
    end
    granted_reader = '0;
    for (int unsigned uplink = 0; uplink < NumUplinks; uplink++) begin
      if (reader_grant[uplink]) granted_reader = UplinkW'(uplink);
    end
  end

  assign urgent_request = writer_valid & writer_urgent;
  assign any_request = (reader_request != '0) || (writer_valid != '0);
  assign any_grant = (reader_grant != '0) || (writer_grant != '0);

  assign one_grant = ($countones({reader_grant, writer_grant}) <= 1);
  assign grant_asked = ((reader_grant & ~reader_request) == '0)
      && ((writer_grant & ~writer_valid) == '0);
  assign spare_used = owner_asks || !any_request || any_grant;
  assign urgent_first = owner_asks || (urgent_request == '0)
      || ((writer_grant & urgent_request) != '0);
  assign port_follows = (ram_enable == any_grant) && (ram_write == (writer_grant != '0))
      && ((writer_grant == '0) || ((ram_address == writer_write[granted_chip].address)
          && (ram_write_data == writer_write[granted_chip].data)
          && (ram_write_full == writer_write[granted_chip].full)))
      && ((reader_grant == '0) || (ram_address == reader_address[granted_reader]));

  always_comb begin
    reader_bound = 1'b1;
    for (int unsigned uplink = 0; uplink < NumUplinks; uplink++) begin
      if (reader_waiting[uplink] && (reader_wait[uplink] >= 2'(ReaderWait))) reader_bound = 1'b0;
    end
    writer_bound = 1'b1;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      if (writer_waiting[chip] && (writer_wait[chip] >= 3'(WriterWait))) writer_bound = 1'b0;
    end
  end

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      one_grant_f : assert (one_grant);
      grant_asked_f : assert (grant_asked);
      owned_slot_f : assert (!owner_asks || owner_granted);
      spare_used_f : assert (spare_used);
      urgent_first_f : assert (urgent_first);
      port_follows_f : assert (port_follows);
      reader_bound_f : assert (reader_bound);
      writer_bound_f : assert (writer_bound);
    end
  end

  // Each bound met exactly, and a spare slot given to each kind of requester
  for (genvar uplink = 0; uplink < NumUplinks; uplink++) begin : g_reader_cover
    always @(posedge clk) begin
      if (rst_n) begin
        reader_worst_c : cover (reader_grant[uplink] && (reader_wait[uplink] == 2'(ReaderWait)));
      end
    end
  end

  for (genvar chip = 0; chip < NumChips; chip++) begin : g_writer_cover
    always @(posedge clk) begin
      if (rst_n) begin
        writer_worst_c : cover (writer_grant[chip] && (writer_wait[chip] == 3'(WriterWait)));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      spare_to_reader_c : cover (!owner_asks && (reader_grant != '0));
      spare_to_urgent_c :
      cover (!owner_asks && ((writer_grant & urgent_request) != '0) && (reader_request != '0));
      spare_to_writer_c : cover (!owner_asks && (writer_grant != '0) && (urgent_request == '0));
    end
  end
`else
  one_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) one_grant);

  grant_asked_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_asked);

  owned_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) owner_asks |-> owner_granted);

  spare_used_a :
  assert property (@(posedge clk) disable iff (!rst_n) spare_used);

  urgent_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) urgent_first);

  port_follows_a :
  assert property (@(posedge clk) disable iff (!rst_n) port_follows);

  reader_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) reader_bound);

  writer_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) writer_bound);
`endif

endmodule
