// Uplink types
package gld_uplink_pkg;

  import gld_pkg::*;

  localparam int unsigned PacketLengthW = 16;
  localparam int unsigned PacketTypeLsb = 28;
  localparam int unsigned PacketTypeW = $bits(gld_packet_type_e);
  localparam int unsigned FlagsW = $bits(gld_chip_flags_t);
  localparam int unsigned CrcW = 32;
  localparam int unsigned MonitorBodyWords = 4;

  // Event words before payload
  localparam int unsigned EventBaseWords = EventHeaderWords + NumChips + TrailerWords;

  // Buffer reads of an event, one per full buffer word of four uplink words
  localparam int unsigned ReadLanes = BufWordW / UpW;
  localparam int unsigned ReadLaneW = $clog2(ReadLanes);
  localparam int unsigned EventReadsW = $clog2(NumChips * ((1 << FragWordsW) / ReadLanes) + 1);

  // Round robin quanta in words
  localparam int unsigned QuantumStepWords = 16;
  localparam int unsigned EventQuantumWords = EventQuantum * QuantumStepWords;
  localparam int unsigned MonitorQuantumWords = MonitorQuantum * QuantumStepWords;

  // Configuration copies
  localparam int unsigned Epochs = 2;

  // Status record layout
  localparam int unsigned StatusPeriodW = 16;
  localparam int unsigned HealthW = $bits(gld_health_e);
  localparam int unsigned StatusLockedLsb = 8;
  localparam int unsigned StatusBusyBit = 12;
  localparam int unsigned OccupancyEntriesLsb = 16;

  // Corrupted-fragment bits in the first trailer word
  localparam int unsigned TrailerCorruptLsb = 16;

  // One fragment of a formatted event
  typedef struct packed {
    logic corrupt;
    gld_chip_flags_t flags;
    logic [FragRegionsW-1:0] regions;
    logic [FragWordsW-1:0] words;
  } gld_uplink_fragment_t;

  // An event accepted from the table with its descriptors read
  typedef struct packed {
    logic [L1IdW-1:0] l1id;
    logic [BcidW-1:0] bcid;
    logic epoch;
    logic [PacketLengthW-1:0] length;
    logic [EventReadsW-1:0] reads;
    gld_uplink_fragment_t [NumChips-1:0] fragment;
  } gld_uplink_job_t;

  // Payload words of each fragment's partial last word, kept beside the job
  typedef gld_tail_t [NumChips-1:0] gld_uplink_tails_t;

  // Monitoring packet body
  typedef struct packed {
    gld_packet_type_e kind;
    logic [MonitorBodyWords-1:0][UpW-1:0] body;
  } gld_monitor_packet_t;

endpackage
