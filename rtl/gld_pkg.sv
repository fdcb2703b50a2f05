// Shared types
package gld_pkg;

  // Sizes
  localparam int unsigned NumChips = 4;
  localparam int unsigned ChipW = $clog2(NumChips);
  localparam int unsigned LinkW = 16;
  localparam int unsigned SyncW = 2;
  localparam int unsigned PayloadW = 64;
  localparam int unsigned BlockW = SyncW + PayloadW;
  localparam int unsigned L1IdW = 32;
  localparam int unsigned BcidW = 12;
  localparam int unsigned TagW = 8;
  localparam int unsigned MatchIdW = 16;
  localparam int unsigned Entries = 64;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned EntryCountW = $clog2(Entries + 1);
  localparam int unsigned Pages = 512;
  localparam int unsigned PageW = $clog2(Pages);
  localparam int unsigned PageCountW = $clog2(Pages + 1);
  localparam int unsigned BufWordW = 128;
  localparam int unsigned WordsPerPage = 4;
  localparam int unsigned BufAddrW = $clog2(Pages * WordsPerPage);
  localparam int unsigned UpW = 32;
  localparam int unsigned TailLanes = BufWordW / UpW - 1;
  localparam int unsigned RegionAddrW = 15;
  localparam int unsigned HitMapW = 8;
  localparam int unsigned TotW = 4;
  localparam int unsigned RecordMinW = RegionAddrW + HitMapW + TotW;
  localparam int unsigned RecordMaxW = RegionAddrW + HitMapW + HitMapW * TotW;
  localparam int unsigned RecordLenW = 6;
  localparam int unsigned TrailerCountW = 16;
  localparam int unsigned FragRegionsW = 12;
  localparam int unsigned FragWordsW = 13;
  localparam int unsigned TimeoutW = 16;
  localparam int unsigned CounterW = 32;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ByteW = 8;
  localparam int unsigned ApbStrobeW = ApbDataW / ByteW;
  localparam int unsigned CamEntries = 64;
  localparam int unsigned CamIndexW = $clog2(CamEntries);
  localparam int unsigned CamStaged = 8;
  localparam int unsigned ReadbackAddrW = 16;
  localparam int unsigned ReadbackDataW = 32;
  localparam int unsigned CreditRateW = 12;
  localparam int unsigned CreditDepthW = 16;
  localparam int unsigned PoolAlphaW = 3;
  localparam int unsigned HealthWindowW = 16;
  localparam int unsigned HealthErrorsW = 4;
  localparam int unsigned LockLossLimitW = 16;
  localparam int unsigned MaskedCountW = 4;
  // Resync requests to one chip are at least four cycles apart (two APB writes) and a header
  // reaches the table within 16 cycles of its last link word. Fewer than eight requests can
  // therefore pass a header on its way, and a count modulo 8 tells them apart.
  localparam int unsigned ResyncCountW = 3;

  // Uplinks, chosen per event by the four lowest L1 ID bits
  localparam int unsigned NumUplinks = 2;
  localparam int unsigned UplinkW = $clog2(NumUplinks);
  localparam int unsigned UplinkMapIndexW = 4;
  localparam int unsigned UplinkMapW = 1 << UplinkMapIndexW;

  typedef logic [UplinkW-1:0] gld_uplink_t;

  // Sync headers, bit 0 first
  localparam logic [SyncW-1:0] SyncData = 2'b10;
  localparam logic [SyncW-1:0] SyncControl = 2'b01;

  // Control block type, payload byte 0
  typedef enum logic [7:0] {
    BlockIdle     = 8'h1E,
    BlockHeader   = 8'h78,
    BlockTrailer  = 8'hB4,
    BlockReadback = 8'hD2
  } gld_block_type_e;

  // Block lock
  localparam int unsigned LockGoodHeaders = 32;
  localparam int unsigned UnlockWindow = 64;
  localparam int unsigned UnlockBadHeaders = 16;

  // Uplink packet types, header word bits 31:28
  typedef enum logic [3:0] {
    PacketEvent    = 4'h1,
    PacketReadback = 4'h2,
    PacketStatus   = 4'h3
  } gld_packet_type_e;

  localparam int unsigned EventHeaderWords = 3;
  localparam int unsigned TrailerWords = 2;
  localparam int unsigned ReadbackPacketWords = 5;
  localparam int unsigned StatusPacketWords = 7;

  // Event-class to monitoring-class uplink share under backlog
  localparam int unsigned EventQuantum = 15;
  localparam int unsigned MonitorQuantum = 1;

  // Uplink chip flags
  typedef struct packed {
    logic quarantined;
    logic crc_error;
    logic truncated;
    logic missing;
    logic present;
  } gld_chip_flags_t;

  // Entry chip state
  typedef enum logic [2:0] {
    ChipWaiting     = 3'd0,
    ChipBound       = 3'd1,
    ChipDone        = 3'd2,
    ChipSkipped     = 3'd3,
    ChipTimedOut    = 3'd4,
    ChipQuarantined = 3'd5
  } gld_chip_state_e;

  // Chip health
  typedef enum logic [1:0] {
    HealthNormal      = 2'd0,
    HealthSuspect     = 2'd1,
    HealthQuarantined = 2'd2,
    HealthResyncing   = 2'd3
  } gld_health_e;

  // Bind outcome, in classification order
  typedef enum logic [2:0] {
    BindBound       = 3'd0,
    BindQuarantined = 3'd1,
    BindLate        = 3'd2,
    BindRejected    = 3'd3,
    BindDuplicate   = 3'd4,
    BindDesync      = 3'd5,
    BindSlip        = 3'd6
  } gld_bind_result_e;

  // Configuration, one copy per epoch
  typedef struct packed {
    logic [TimeoutW-1:0] timeout;
    logic [TotW-1:0] tot_threshold;
    logic [FragRegionsW-1:0] region_cap;
    logic [PageW-1:0] guarantee_pages;
    logic [PoolAlphaW-1:0] pool_alpha_log2;
    logic [CreditRateW-1:0] credit_rate;
    logic [CreditDepthW-1:0] credit_depth;
    logic [PageCountW-1:0] busy_pages_high;
    logic [PageCountW-1:0] busy_pages_low;
    logic [EntryCountW-1:0] busy_entries_high;
    logic [EntryCountW-1:0] busy_entries_low;
    logic [15:0] status_period;
    logic [HealthWindowW-1:0] health_window;
    logic [HealthErrorsW-1:0] health_errors;
    logic [LockLossLimitW-1:0] lock_loss_limit;
    logic [UplinkMapW-1:0] uplink_map;
  } gld_cfg_t;

  localparam gld_cfg_t CfgReset = '{
      timeout: 16'd2000,
      tot_threshold: 4'd0,
      region_cap: 12'd255,
      guarantee_pages: 9'd48,
      pool_alpha_log2: 3'd3,
      credit_rate: 12'd120,
      credit_depth: 16'd1024,
      busy_pages_high: 10'd448,
      busy_pages_low: 10'd384,
      busy_entries_high: 7'd56,
      busy_entries_low: 7'd48,
      status_period: 16'd0,
      health_window: 16'd8192,
      health_errors: 4'd4,
      lock_loss_limit: 16'd4096,
      uplink_map: 16'h0000
  };

  // Hot-pixel CAM entry
  typedef struct packed {
    logic valid;
    logic [HitMapW-1:0] mask;
    logic [RegionAddrW-1:0] address;
  } gld_cam_entry_t;

  // One staged CAM write, slot 0 the oldest
  typedef struct packed {
    logic valid;
    logic [ChipW-1:0] chip;
    logic [CamIndexW-1:0] index;
    gld_cam_entry_t entry;
  } gld_cam_write_t;

  // CAM load at commit
  typedef struct packed {
    logic epoch;
    gld_cam_write_t [CamStaged-1:0] writes;
  } gld_cam_load_t;

  // Front end to parser
  typedef struct packed {
    logic control;
    logic [PayloadW-1:0] payload;
  } gld_block_t;

  typedef struct packed {
    logic locked;
    logic lock_lost;
    logic bit_error;
  } gld_link_status_t;

  // Region record
  typedef struct packed {
    logic [RegionAddrW-1:0] address;
    logic [HitMapW-1:0] hit_map;
    logic [HitMapW*TotW-1:0] tot;
  } gld_region_t;

  typedef enum logic [1:0] {
    TokenHeader  = 2'd0,
    TokenRecord  = 2'd1,
    TokenTrailer = 2'd2
  } gld_token_kind_e;

  // Fragment token, parser to filter and filter to writer
  typedef struct packed {
    gld_token_kind_e kind;
    gld_region_t region;
    logic [TagW-1:0] tag;
    logic [BcidW-1:0] bcid;
    logic [EntryW-1:0] entry;
    logic epoch;
    logic crc_error;
    logic truncated;
  } gld_token_t;

  // Parser to matcher
  typedef struct packed {
    logic [TagW-1:0]         tag;
    logic [BcidW-1:0]        bcid;
    logic [ResyncCountW-1:0] resync_count;
  } gld_bind_req_t;

  // Bind answer, in request order
  typedef struct packed {
    gld_bind_result_e result;
    logic [EntryW-1:0] entry;
    logic epoch;
  } gld_bind_rsp_t;

  // Chip readback
  typedef struct packed {
    logic [ReadbackAddrW-1:0] address;
    logic [ReadbackDataW-1:0] data;
  } gld_readback_t;

  // Trigger
  typedef struct packed {
    logic [L1IdW-1:0] l1id;
    logic [BcidW-1:0] bcid;
  } gld_trigger_t;

  // Done notice
  typedef struct packed {
    logic [EntryW-1:0] entry;
    logic [ChipW-1:0]  chip;
  } gld_done_t;

  // Payload words of a fragment's last buffer word when it is partial
  typedef logic [TailLanes-1:0][UpW-1:0] gld_tail_t;

  // Fragment descriptor, one per entry and chip. The tail is the top field, because the writers
  // and the descriptor store keep it in plain flops and the fields below it in protected ones.
  typedef struct packed {
    gld_tail_t tail;
    logic [PageW-1:0] head_page;
    logic [FragWordsW-1:0] words;
    logic [FragRegionsW-1:0] regions;
    logic truncated;
    logic crc_error;
  } gld_desc_t;

  // Table to scheduler
  typedef struct packed {
    logic [EntryW-1:0] entry;
    logic [L1IdW-1:0] l1id;
    logic [BcidW-1:0] bcid;
    logic epoch;
    gld_chip_state_e [NumChips-1:0] state;
  } gld_release_t;

  // Scheduler to buffer
  typedef struct packed {
    logic [EntryW-1:0] entry;
    logic [ChipW-1:0]  chip;
  } gld_desc_req_t;

  // The head page's shape comes with the command, worked out where the descriptor is answered,
  // so the reader's walker takes a command with no arithmetic behind the scheduler's queue.
  typedef struct packed {
    logic [PageW-1:0] head_page;
    logic [FragWordsW-1:0] words;
    logic [ChipW-1:0] chip;
    logic single_page;
    logic no_full_word;
    logic [$clog2(WordsPerPage)-1:0] head_last_word;
  } gld_read_cmd_t;

  function automatic gld_read_cmd_t read_command(
      logic [PageW-1:0] head_page, logic [FragWordsW-1:0] words, logic [ChipW-1:0] chip);
    localparam int unsigned Lanes = BufWordW / UpW;
    localparam int unsigned WordIndexBits = $clog2(WordsPerPage);
    gld_read_cmd_t command;
    command.head_page = head_page;
    command.words = words;
    command.chip = chip;
    command.single_page = (words <= FragWordsW'(WordsPerPage * Lanes));
    command.no_full_word = (words < FragWordsW'(Lanes));
    command.head_last_word = WordIndexBits'((words >> $clog2(Lanes)) - 1'b1);
    return command;
  endfunction

  // Uplink control, registers to the uplink unit, acting at once
  typedef struct packed {
    gld_uplink_t monitor;
    logic [NumUplinks-1:0] enable;
  } gld_uplink_ctrl_t;

  localparam gld_uplink_ctrl_t UplinkCtrlReset = '{monitor: '0, enable: '1};

  // Counter increments of one uplink per cycle
  typedef struct packed {
    logic event_sent;
    logic event_discarded;
    logic uplink_word;
  } gld_uplink_counts_t;

  // Check-bit flip request, registers to buffer
  typedef struct packed {
    logic armed;
    logic codeword;
    logic double_flip;
    logic [2:0] check_bit;
  } gld_ecc_inject_t;

  // Buffer error report, every cycle
  typedef struct packed {
    logic [2:0] corrected;
    logic [2:0] uncorrectable;
    logic fatal;
    logic [1:0] fatal_array;
    logic [8:0] fatal_address;
    logic rebuild;
    logic [PageCountW-1:0] pages_lost;
    logic guarantee_at_risk;
  } gld_ecc_report_t;

  // Counter increments, one struct per chip per cycle
  typedef struct packed {
    logic lock_loss;
    logic bit_error;
    logic crc_error;
    logic region_received;
    logic [MaskedCountW-1:0] regions_masked;
    logic [TrailerCountW-1:0] regions_truncated;
    logic [TrailerCountW-1:0] regions_dropped;
    logic fragment_late;
    logic fragment_duplicate;
    logic fragment_unmatched;
    logic fragment_desync;
    logic fragment_quarantined;
    logic fragment_truncated;
    logic fragment_lost;
    logic data_outside;
    logic timeout;
    logic quarantine;
    logic readback_overflow;
    // Up to two a cycle, since a descriptor and a chain of one chip can fail on one edge
    logic [1:0] fragment_corrupted;
  } gld_chip_counts_t;

  typedef struct packed {
    logic trigger_accepted;
    logic trigger_rejected;
    logic busy_cycle;
    logic monitor_packet;
    logic tmr_correction;
  } gld_global_counts_t;

  // Per-chip counter index, register offset is index times four
  typedef enum logic [4:0] {
    CntLockLosses           = 5'd0,
    CntBitErrors            = 5'd1,
    CntCrcErrors            = 5'd2,
    CntRegionsReceived      = 5'd3,
    CntRegionsMasked        = 5'd4,
    CntRegionsTruncated     = 5'd5,
    CntRegionsDropped       = 5'd6,
    CntFragmentsLate        = 5'd7,
    CntFragmentsDuplicate   = 5'd8,
    CntFragmentsUnmatched   = 5'd9,
    CntFragmentsDesync      = 5'd10,
    CntFragmentsQuarantined = 5'd11,
    CntFragmentsTruncated   = 5'd12,
    CntFragmentsLost        = 5'd13,
    CntDataOutside          = 5'd14,
    CntTimeouts             = 5'd15,
    CntQuarantines          = 5'd16,
    CntReadbackOverflows    = 5'd17,
    CntFragmentsCorrupted   = 5'd18
  } gld_chip_counter_e;

  localparam int unsigned ChipCounters = int'(CntFragmentsCorrupted) + 1;
  localparam int unsigned GlobalCounters = $bits(gld_global_counts_t);

  // Counter sources, one gld_chip_counts_t per unit
  localparam int unsigned SourceLink = 0;
  localparam int unsigned SourceParser = 1;
  localparam int unsigned SourceFilter = 2;
  localparam int unsigned SourceCore = 3;
  localparam int unsigned SourceBuffer = 4;
  localparam int unsigned SourceUplink = 5;
  // The second reader and the descriptor store carry only corrupted-fragment counts. They are
  // sources of their own so that no two fragments share one increment bit in a cycle.
  localparam int unsigned SourceSecondReader = 6;
  localparam int unsigned SourceDescriptors = 7;
  localparam int unsigned CounterSources = SourceDescriptors + 1;
  localparam int unsigned FullCounterSources = SourceSecondReader;

  // Helpers
  function automatic gld_uplink_t uplink_of(input logic [UplinkMapW-1:0] uplink_map,
                                            input logic [UplinkMapIndexW-1:0] l1id_low);
    uplink_of = gld_uplink_t'(uplink_map[l1id_low]);
  endfunction

  function automatic logic [RecordLenW-1:0] record_length(input logic [HitMapW-1:0] hit_map);
    record_length = RecordLenW'(RegionAddrW + HitMapW) + RecordLenW'(TotW * $countones(hit_map));
  endfunction

  // Check bits of a SECDED codeword over data_w bits: the Hamming bound plus one
  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned parity_w;
    parity_w = 1;
    while ((32'd1 << parity_w) < data_w + parity_w + 1) begin
      parity_w++;
    end
    return parity_w + 1;
  endfunction

endpackage
