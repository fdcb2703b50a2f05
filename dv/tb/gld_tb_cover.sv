// Cover points of the top-level testbench
module gld_tb_cover;
  int cover_chip;
  int cover_flag_set;
  int cover_packet_type;
  bit cover_stalled;
  bit cover_busy;

  covergroup event_chip_cg;
    chip: coverpoint cover_chip {bins chip[] = {[0:3]};}
    outcome: coverpoint cover_flag_set {
      bins present = {5'b00001};
      bins present_truncated = {5'b00101};
      bins present_crc_error = {5'b01001};
      bins missing = {5'b00010};
      bins missing_quarantined = {5'b10010};
    }
    chip_outcome: cross chip, outcome;
  endgroup

  covergroup packet_cg;
    packet_type: coverpoint cover_packet_type {bins event_packet = {1}; bins readback = {2}; bins status = {3};}
  endgroup

  covergroup port_cg;
    stalled: coverpoint cover_stalled {bins held = {1};}
    busy: coverpoint cover_busy {bins high = {1};}
  endgroup

  event_chip_cg event_chip_cover = new();
  packet_cg packet_cover = new();
  port_cg port_cover = new();

  function automatic void sample_event(int chip, int flags);
    cover_chip = chip;
    cover_flag_set = flags;
    event_chip_cover.sample();
  endfunction

  function automatic void sample_packet(int packet_type);
    cover_packet_type = packet_type;
    packet_cover.sample();
  endfunction

  function automatic void sample_ports(bit stalled, bit busy);
    cover_stalled = stalled;
    cover_busy = busy;
    port_cover.sample();
  endfunction
endmodule
