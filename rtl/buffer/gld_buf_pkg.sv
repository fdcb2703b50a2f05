// Fragment buffer internal types
package gld_buf_pkg;

  import gld_pkg::*;

  localparam int unsigned PageBits = WordsPerPage * BufWordW;
  localparam int unsigned PageRoomW = $clog2(PageBits + 1);
  localparam int unsigned WordBitW = $clog2(BufWordW);
  localparam int unsigned WordIndexW = $clog2(WordsPerPage);
  localparam int unsigned LanesPerWord = BufWordW / UpW;
  localparam int unsigned LaneW = $clog2(LanesPerWord);
  localparam int unsigned PageLanes = WordsPerPage * LanesPerWord;
  localparam int unsigned UpShift = $clog2(UpW);
  localparam int unsigned FragBitsW = FragWordsW + UpShift;

  // Share credit in sixteenths of a bit
  localparam int unsigned CreditFracW = 4;
  localparam int unsigned CreditDepthShift = UpShift + CreditFracW;
  localparam int unsigned CreditSignW = 1;
  localparam int unsigned CreditW = CreditDepthW + CreditDepthShift + CreditSignW;

  // Descriptor size limit
  localparam logic [FragBitsW-1:0] MaxFragBits = FragBitsW'(((1 << FragWordsW) - 1) * UpW);

  // Error correction: two codewords per buffer word, over its even and its odd bits
  localparam int unsigned HalfWordW = BufWordW / 2;
  localparam int unsigned HalfCheckW = secded_check_w(HalfWordW);
  localparam int unsigned WordCheckW = 2 * HalfCheckW;

  // Record length from its hit count
  localparam int unsigned HitCountW = $clog2(HitMapW + 1);
  localparam int unsigned RecordBaseLen = RegionAddrW + HitMapW;
  localparam int unsigned TotShift = $clog2(TotW);

  // Most hits that a record may carry to fit in a length of so many units, negative if none
  // fits. The writer's decisions compare hit counts against these, which are ready from registers
  // well before the count, so no adder stands between the token and the decision.
  function automatic logic signed [HitCountW:0] hits_within(input logic [RecordLenW-1:0] length);
    if (length < RecordLenW'(RecordBaseLen)) begin
      return '1;
    end
    return (HitCountW + 1)'((length - RecordLenW'(RecordBaseLen)) >> TotShift);
  endfunction

  // Record-length units, saturated
  function automatic logic [RecordLenW-1:0] length_units(input logic [CreditW-1:0] value);
    return (value >= CreditW'({RecordLenW{1'b1}})) ? '1 : value[RecordLenW-1:0];
  endfunction

  // Page link entry with owner
  typedef struct packed {
    logic [ChipW-1:0] owner;
    logic [PageW-1:0] next;
  } gld_link_entry_t;

  typedef struct packed {
    logic [PageW-1:0] page;
    gld_link_entry_t  entry;
  } gld_link_write_t;

  localparam int unsigned LinkDataW = $bits(gld_link_entry_t);
  localparam int unsigned LinkCheckW = secded_check_w(LinkDataW);

  // Buffer word write, with full clear for a fragment's partial last word, which is never read
  typedef struct packed {
    logic [BufAddrW-1:0] address;
    logic                full;
    logic [BufWordW-1:0] data;
  } gld_buf_write_t;

  // Page returned to the free store, with the chip it was charged to. The reader marks the last
  // page it frees of each chain.
  typedef struct packed {
    logic [PageW-1:0] page;
    logic [ChipW-1:0] owner;
    logic             last;
  } gld_page_free_t;

  // Chain page to read. Only the full buffer words of a fragment are read, so a page gives words
  // 0 to last_word, and an empty page, which holds only the fragment's partial last word, is freed
  // without a read. A fill page stands for full words lost behind a broken link and is sent as
  // zero words without a buffer read.
  typedef struct packed {
    logic [PageW-1:0]      page;
    logic [ChipW-1:0]      owner;
    logic [WordIndexW-1:0] last_word;
    logic                  empty;
    logic                  fill;
    logic                  fragment_start;
    logic                  chain_end;
  } gld_read_page_t;

  // Buffer word on its way from the SRAM to the prefetch FIFO
  typedef struct packed {
    logic             valid;
    logic [ChipW-1:0] owner;
    logic             fill;
    logic             fragment_start;
  } gld_read_tag_t;

endpackage
