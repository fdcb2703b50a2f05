// Cover points of the top-level testbench
module gld_tb_cover;
  int cover_chip;
  int cover_flag_set;
  int cover_packet_type;
  bit cover_stalled;
  bit cover_busy;
  int cover_uplink;
  bit cover_discarded;
  bit cover_cut;
  bit cover_monitor_busy;
  longint cuts_seen[2];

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
    uplink: coverpoint cover_uplink {bins uplink[] = {[0:1]};}
    packet_class: coverpoint cover_packet_type {bins event_packet = {1}; bins monitoring = {2, 3};}
    uplink_class: cross uplink, packet_class;
  endgroup

  // Drops on each uplink, sampled every cycle
  covergroup drop_cg;
    uplink: coverpoint cover_uplink {bins uplink[] = {[0:1]};}
    discarded: coverpoint cover_discarded {bins event_discarded = {1};}
    cut: coverpoint cover_cut {bins packet_cut = {1};}
    uplink_discarded: cross uplink, discarded;
    uplink_cut: cross uplink, cut;
  endgroup

  // Writes that move the monitoring class
  covergroup monitor_move_cg;
    old_owner: coverpoint cover_uplink {bins uplink[] = {[0:1]};}
    packet: coverpoint cover_monitor_busy {bins idle = {0}; bins under_way = {1};}
  endgroup

  covergroup port_cg;
    stalled: coverpoint cover_stalled {bins held = {1};}
    busy: coverpoint cover_busy {bins high = {1};}
  endgroup

  event_chip_cg event_chip_cover = new();
  packet_cg packet_cover = new();
  port_cg port_cover = new();
  drop_cg drop_cover = new();
  monitor_move_cg monitor_move_cover = new();

  function automatic void sample_event(int chip, int flags);
    cover_chip = chip;
    cover_flag_set = flags;
    event_chip_cover.sample();
  endfunction

  function automatic void sample_packet(int uplink, int packet_type);
    cover_uplink = uplink;
    cover_packet_type = packet_type;
    packet_cover.sample();
  endfunction

  // A cut shows as a step of the scoreboard's count of cut packets
  function automatic void sample_drops(int uplink, bit discarded, longint cut_packets);
    cover_uplink = uplink;
    cover_discarded = discarded;
    cover_cut = cut_packets > cuts_seen[uplink];
    cuts_seen[uplink] = cut_packets;
    drop_cover.sample();
  endfunction

  // A monitoring packet is under way on the old owner from its first word offered to its last
  // word taken
  function automatic void sample_monitor_move(int old_owner, int words_taken, int unsigned first_word,
                                              bit offered, int unsigned offered_word);
    cover_uplink = old_owner;
    if (words_taken > 0) cover_monitor_busy = first_word[31:28] inside {4'd2, 4'd3};
    else cover_monitor_busy = offered && offered_word[31:28] inside {4'd2, 4'd3};
    monitor_move_cover.sample();
  endfunction

  function automatic void sample_ports(bit stalled, bit busy);
    cover_stalled = stalled;
    cover_busy = busy;
    port_cover.sample();
  endfunction
endmodule
