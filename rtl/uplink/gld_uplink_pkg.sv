// Uplink scheduler types shared by the scheduler, its formatter and the monitoring queues
package gld_uplink_pkg;

  import gld_pkg::*;

  localparam int unsigned PacketLengthW = 16;
  localparam int unsigned PacketTypeLsb = 28;
  localparam int unsigned MonitorBodyWords = 3;

  // Event length without payload: three header words, four fragment headers, two trailer words
  localparam int unsigned EventBaseWords = EventHeaderWords + NumChips + TrailerWords;

  // Deficit round robin quanta in words, the package's 15 to 1 share in steps of 16 words
  localparam int unsigned QuantumStepWords = 16;
  localparam int unsigned EventQuantumWords = EventQuantum * QuantumStepWords;
  localparam int unsigned MonitorQuantumWords = MonitorQuantum * QuantumStepWords;

  // One fragment of a formatted event
  typedef struct packed {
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
    gld_uplink_fragment_t [NumChips-1:0] fragment;
  } gld_uplink_job_t;

  // A readback or status packet, header and trailer added by the formatter
  typedef struct packed {
    gld_packet_type_e kind;
    logic [MonitorBodyWords-1:0][UpW-1:0] body;
  } gld_monitor_packet_t;

endpackage
