// Page allocator
//
// Pages come from a fresh-page counter until every page has been handed out once, then from a
// FIFO of returned pages in a two-port RAM, so reset needs no sweep. One spare page is granted
// per cycle by round robin among the writers, and the quota is decided at that grant: the page
// is charged to the chip as it leaves, and uncharged when the reader frees it or the writer
// returns it unused. A writer taking its spare into a chain therefore never touches the counts.
// Releases and returns are both taken on the cycle they are offered. A page freed by a reader
// goes into the FIFO at once, and a returned spare waits in a slot of its chip for a cycle
// without a release, or goes back to its own writer at the chip's next grant.
//
// Every page is free, charged or lost. We count the pages each writer holds and the chains each
// chip has stored, so that the charge of a chain that can no longer be read (its descriptor or a
// link was lost) moves to lost once the chip has nothing stored and nothing on its way back.
// When pages are lost, or software asks, and the buffer is idle, the free store is rebuilt with
// every page. The returned-page FIFO stores its pages with check bits, and an entry with a double
// error is dropped and its page lost. Control state is held in protected registers.
module gld_page_alloc
  import gld_pkg::*;
  import gld_buf_pkg::*;
#(
    parameter type cfg_t = gld_cfg_t,
    // Proofs use a smaller power of two. Page numbers then sit in the low bits of the ports.
    parameter int unsigned NumPages = Pages
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg_now,

    // Spare pages for the writers
    input  logic [NumChips-1:0] page_request,
    output logic [NumChips-1:0] page_grant,
    output logic [   PageW-1:0] page_granted,
    output logic                page_available,
    output logic [NumChips-1:0] quota_refused,

    // Pages released by the reader
    input  logic           release_valid,
    output logic           release_ready,
    input  gld_page_free_t release_page,

    // Spare pages returned by the writers
    input  logic [NumChips-1:0]            spare_return_valid,
    output logic [NumChips-1:0]            spare_return_ready,
    input  logic [NumChips-1:0][PageW-1:0] spare_return_page,

    // Chains stored and stranded, writers' pages
    input  logic [  NumChips-1:0]                 chain_stored,
    input  logic [  NumChips-1:0][PageCountW-1:0] chain_pages,
    input  logic [  NumChips-1:0]                 chain_stranded,
    input  logic                                  reader_idle,
    input  logic                                  abandon_valid,
    output logic                                  abandon_ready,
    input  logic [     ChipW-1:0]                 abandon_owner,
    input  logic [PageCountW-1:0]                 abandon_pages,
    input  logic                                  reclaim,

    output logic [PageCountW-1:0] used_pages,
    output logic [PageCountW-1:0] free_pages,
    output logic [PageCountW-1:0] lost_pages,
    output logic                  rebuild,
    output logic                  guarantee_at_risk,

    // Returned-page FIFO decode
    output logic             free_corrected,
    output logic             free_uncorrectable,
    output logic [PageW-1:0] free_error_slot,

    // Upset report
    output logic tmr_mismatch
);

  localparam int unsigned PageIndexW = $clog2(NumPages);
  localparam int unsigned CountW = $clog2(NumPages + 1);
  localparam logic [CountW-1:0] AllPages = CountW'(NumPages);
  localparam int unsigned PrefetchDepth = 2;
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam logic [NumChips-1:0] FirstChip = NumChips'(1'b1);
  localparam int unsigned FreeCheckW = secded_check_w(PageIndexW);
  localparam int unsigned FreeWordW = FreeCheckW + PageIndexW;

  // The FIFO pointers wrap at a power of two
  if (NumPages != (1 << PageIndexW) || NumPages > Pages) begin : g_size_check
    $fatal(1, "gld_page_alloc: NumPages must be a power of two up to %0d", Pages);
  end

  // Quota widths
  localparam int unsigned QuotaW = (CountW > PageW) ? CountW : PageW;
  localparam int unsigned PoolTotalW = QuotaW + ChipW;
  localparam int unsigned AlphaFractionW = 3;
  localparam int unsigned AlphaLog2Max = 7;
  localparam int unsigned ScaledW = CountW + AlphaLog2Max;
  localparam int unsigned CompareW = ScaledW + AlphaFractionW;

  typedef struct packed {
    logic [PageIndexW-1:0] write_pointer;
    logic [PageIndexW-1:0] read_pointer;
    logic [CountW-1:0]     count;
    logic                  fetch_inflight;
  } queue_t;

  typedef struct packed {
    logic [CountW-1:0] charged;
    logic [CountW-1:0] pool_used;
    logic              below_guarantee;
    logic              quota_ok;
    logic [2:0]        recent;
  } chip_quota_t;

  typedef struct packed {
    logic [PoolTotalW-1:0] pool_total;
    logic [2:0]            pool_recent;
  } pool_t;

  // Pages a writer holds (its spare and its open chain) and chains the chip has stored
  typedef struct packed {
    logic [CountW-1:0]      held;
    logic [EntryCountW-1:0] stored;
  } chip_chains_t;

  // Charge of the pages behind a broken link, moved to lost on a later cycle
  typedef struct packed {
    logic              valid;
    logic [ChipW-1:0]  owner;
    logic [CountW-1:0] amount;
  } abandon_t;

  // Grants are held from the cycle after the rebuild is asked for, and the drain starts one
  // cycle later if the buffer is still idle
  typedef struct packed {
    logic [CountW-1:0] lost;
    logic              hold;
    logic              draining;
  } loss_t;

  // Fresh pages
  logic [CountW-1:0] fresh_count;
  (* keep *) logic [CountW-1:0] fresh_count_up;
  logic [CountW-1:0] fresh_count_next;
  logic fresh_left;

  // Returned-page FIFO
  queue_t queue;
  queue_t queue_next;
  (* keep *) logic [PageIndexW-1:0] read_pointer_up;
  (* keep *) logic [CountW-1:0] queue_count_up;
  (* keep *) logic [CountW-1:0] queue_count_down;
  logic ram_write;
  logic [PageIndexW-1:0] ram_write_page;
  logic ram_read;
  logic [FreeWordW-1:0] ram_write_word;
  logic [FreeCheckW-1:0] ram_write_check;
  logic [FreeWordW-1:0] ram_read_word;
  logic [PageIndexW-1:0] ram_read_data;
  logic read_single;
  logic read_double;
  logic fetch_keep;
  logic fetch_drop;
  logic drop_pending;
  logic drop_mismatch;
  logic prefetch_in_ready;
  logic prefetch_valid;
  logic prefetch_pop;
  logic [PageIndexW-1:0] prefetch_page;
  logic [PrefetchCountW-1:0] prefetch_count;

  // Grants
  logic offer_valid;
  logic [NumChips-1:0] grant_eligible;
  logic [NumChips-1:0] settled;
  logic pool_grant;
  logic grant_any;
  logic [$clog2(NumChips)-1:0] grant_index;

  // Releases, returns and the returned spares waiting for the FIFO
  typedef struct packed {
    logic                  valid;
    logic [PageIndexW-1:0] page;
  } spare_slot_t;

  spare_slot_t [NumChips-1:0] spare_slot;
  spare_slot_t [NumChips-1:0] spare_slot_next;
  logic [NumChips-1:0] spare_slot_mismatch;
  logic [NumChips-1:0] slot_held;
  logic [NumChips-1:0] slot_offer;
  logic [NumChips-1:0] grant_request;
  logic own_spare;
  logic certain_pop;
  logic [NumChips-1:0] slot_request;
  logic [NumChips-1:0] slot_write;
  logic [ChipW-1:0] slot_index;
  logic slot_write_any;
  logic [2:0] slot_count;
  logic [2:0] returned_count;

  // Pages out
  logic [PageCountW-1:0] used_pages_next;

  // Quota
  chip_quota_t [NumChips-1:0] quota;
  chip_quota_t [NumChips-1:0] quota_next;
  logic [NumChips-1:0] release_uncharge;
  logic [NumChips-1:0] return_uncharge;
  (* keep *) logic [NumChips-1:0][CountW-1:0] charged_up;
  logic [NumChips-1:0][CountW-1:0] held_up;
  logic [NumChips-1:0][CountW-1:0] held_down;
  logic [NumChips-1:0][CountW-1:0] held_down_two;
  logic [NumChips-1:0][CountW-1:0] kept;
  logic [NumChips-1:0][CountW-1:0] kept_up;
  logic [NumChips-1:0][CountW-1:0] kept_down;
  logic [NumChips-1:0][CountW-1:0] kept_down_two;
  (* keep *) logic [NumChips-1:0][CountW-1:0] charged_stay;
  (* keep *) logic [NumChips-1:0][CountW-1:0] charged_rise;
  (* keep *) logic [NumChips-1:0][CountW-1:0] charged_fall;
  (* keep *) logic [NumChips-1:0][CountW-1:0] charged_fall_two;
  (* keep *) logic [NumChips-1:0][CountW-1:0] charged_down;
  (* keep *) logic [NumChips-1:0][CountW-1:0] charged_down_two;
  logic [QuotaW-1:0] guarantee;
  logic [PoolTotalW-1:0] guaranteed_total;
  pool_t pool;
  pool_t pool_next;
  logic [PoolTotalW-1:0] pool_total;
  logic [PoolTotalW-1:0] pool_total_next;
  logic [PoolTotalW-1:0] pool_size;
  logic [PoolTotalW-1:0] pool_free;
  logic [ScaledW-1:0] pool_free_scaled;

  // Chains, losses and rebuild
  logic [NumChips-1:0] chains_mismatch;
  chip_chains_t [NumChips-1:0] chains;
  chip_chains_t [NumChips-1:0] chains_next;
  logic [NumChips-1:0] spare_taken;
  logic [NumChips-1:0] last_freed;
  abandon_t abandon;
  abandon_t abandon_next;
  logic abandon_apply;
  loss_t loss;
  loss_t loss_next;
  logic [NumChips-1:0] strand_ready;
  logic [NumChips-1:0] strand;
  logic strand_any;
  logic [CountW-1:0] lost_base;
  (* keep *) logic [NumChips-1:0][CountW-1:0] lost_stranded;
  (* keep *) logic [CountW-1:0] lost_abandoned;
  logic [CountW-1:0] lost_moved;
  logic [NumChips-1:0] transfer;
  logic idle;
  logic drain_pop;

  // Upset flags
  logic abandon_mismatch;
  logic loss_mismatch;
  logic fresh_mismatch;
  logic queue_mismatch;
  logic used_mismatch;
  logic [NumChips-1:0] quota_mismatch;
  logic pool_mismatch;
  logic grant_arb_mismatch;
  logic slot_arb_mismatch;
  logic prefetch_mismatch;

  // Page on offer. A chip whose returned spare still waits in its slot gets that page back, and
  // the others get a fresh page or one from the FIFO.
  assign fresh_left = (fresh_count != AllPages);
  assign offer_valid = fresh_left || prefetch_valid;
  assign own_spare = spare_slot[grant_index].valid;
  assign page_granted = own_spare ? spare_slot[grant_index].page
      : fresh_left ? fresh_count[PageIndexW-1:0] : prefetch_page;
  assign page_available = offer_valid || queue.fetch_inflight || (queue.count != '0)
      || (slot_count != '0);

  for (genvar chip = 0; chip < NumChips; chip++) begin : gen_offer
    assign slot_held[chip]  = spare_slot[chip].valid;
    assign slot_offer[chip] = slot_held[chip] || offer_valid;
  end

  assign grant_request = page_request & grant_eligible & slot_offer & {NumChips{!loss.hold}};

  gld_rr_arb #(
      .N(NumChips)
  ) u_grant_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (grant_request),
      .advance     (1'b1),
      .grant       (page_grant),
      .grant_index (grant_index),
      .grant_valid (grant_any),
      .tmr_mismatch(grant_arb_mismatch)
  );

  // Releases and returns
  // Both are taken at once, so a returned spare is uncharged on the cycle its writer offers it
  // and can never be taken back into a new fragment unseen. The slot of a chip is always empty
  // when its writer returns a spare, because the writer first needs a grant, which empties it.
  assign release_ready = 1'b1;
  assign spare_return_ready = '1;

  always_comb begin
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      spare_slot_next[chip] = spare_slot[chip];
      if (rebuild || (page_grant[chip] && own_spare) || slot_write[chip]) begin
        spare_slot_next[chip].valid = 1'b0;
      end
      if (spare_return_valid[chip]) begin
        spare_slot_next[chip].valid = 1'b1;
        spare_slot_next[chip].page  = spare_return_page[chip][PageIndexW-1:0];
      end
    end
  end

  for (genvar chip = 0; chip < NumChips; chip++) begin : gen_spare_slot
    gld_tmr_reg #(
        .T(spare_slot_t)
    ) u_tmr_slot (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (spare_slot_next[chip]),
        .value   (spare_slot[chip]),
        .mismatch(spare_slot_mismatch[chip])
    );
  end

  // A waiting spare goes into the FIFO on a cycle without a release, unless its chip may be
  // granted it in the same cycle
  for (genvar chip = 0; chip < NumChips; chip++) begin : gen_slot_request
    assign slot_request[chip] = spare_slot[chip].valid && !release_valid && !rebuild
        && !grant_request[chip];
  end

  gld_rr_arb #(
      .N(NumChips)
  ) u_slot_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (slot_request),
      .advance     (1'b1),
      .grant       (slot_write),
      .grant_index (slot_index),
      .grant_valid (slot_write_any),
      .tmr_mismatch(slot_arb_mismatch)
  );

  always_comb begin
    slot_count = '0;
    returned_count = '0;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      slot_count = slot_count + 3'(spare_slot[chip].valid);
      returned_count = returned_count + 3'(spare_return_valid[chip]);
    end
  end

  assign ram_write = release_valid || slot_write_any;
  assign ram_write_page = release_valid ? release_page.page[PageIndexW-1:0]
      : spare_slot[slot_index].page;

  // Read ahead into the prefetch FIFO, one page in flight. A rebuild first drains the prefetch
  // FIFO into the lost count, which it then clears.
  assign drain_pop = loss.draining && prefetch_valid;
  assign prefetch_pop = (grant_any && !own_spare && !fresh_left) || drain_pop;

  // The read ahead counts on a grant's pop only when no requesting chip has a spare in its slot.
  // Which chip wins comes too late for the returned-page pointers, and a grant of a slot's own
  // page pops nothing, so while such a chip asks the read waits for room without the pop.
  assign certain_pop = (grant_any && !fresh_left && ((grant_request & slot_held) == '0))
      || drain_pop;
  assign ram_read = (queue.count != '0) && !loss.draining
      && ((32'(prefetch_count) + 32'(queue.fetch_inflight) - 32'(certain_pop)) < PrefetchDepth);

  gld_secded_enc #(
      .DataW(PageIndexW)
  ) u_encoder (
      .data (ram_write_page),
      .check(ram_write_check)
  );

  assign ram_write_word = {ram_write_check, ram_write_page};

  gld_ram_2p #(
      .WIDTH(FreeWordW),
      .DEPTH(NumPages)
  ) u_returned_pages (
      .clk          (clk),
      .write_enable (ram_write),
      .write_address(queue.write_pointer),
      .write_data   (ram_write_word),
      .read_enable  (ram_read),
      .read_address (queue.read_pointer),
      .read_data    (ram_read_word)
  );

  gld_secded_dec #(
      .DataW(PageIndexW)
  ) u_decoder (
      .data        (ram_read_word[PageIndexW-1:0]),
      .check       (ram_read_word[FreeWordW-1:PageIndexW]),
      .data_out    (ram_read_data),
      .single_error(read_single),
      .double_error(read_double)
  );

  // An entry with a double error may name a page in use, so it is dropped and its page lost
  assign fetch_drop = queue.fetch_inflight && read_double;
  assign fetch_keep = queue.fetch_inflight && !read_double;
  assign free_corrected = queue.fetch_inflight && read_single;
  assign free_uncorrectable = fetch_drop;

  // A dropped page counts as lost one cycle later, and as free until then, which keeps the
  // decoder out of the count adders behind the macro's late read data
  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_drop (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (fetch_drop && !rebuild),
      .value   (drop_pending),
      .mismatch(drop_mismatch)
  );
  always_comb begin
    free_error_slot = '0;
    free_error_slot[PageIndexW-1:0] = queue.read_pointer - 1'b1;
  end

  gld_fifo #(
      .T           (logic [PageIndexW-1:0]),
      .DEPTH       (PrefetchDepth),
      .PROTECT_DATA(1'b1)
  ) u_prefetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (fetch_keep),
      .in_ready    (prefetch_in_ready),
      .in_data     (ram_read_data),
      .out_valid   (prefetch_valid),
      .out_ready   (prefetch_pop),
      .out_data    (prefetch_page),
      .count       (prefetch_count),
      .tmr_mismatch(prefetch_mismatch)
  );

  // Fresh-page counter, which hands out every page again after a rebuild
  // The grant decides late, so the incremented count is a kept net and the grant only selects
  assign fresh_count_up = fresh_count + 1'b1;

  always_comb begin
    if (rebuild) begin
      fresh_count_next = '0;
    end else if (grant_any && !own_spare && fresh_left) begin
      fresh_count_next = fresh_count_up;
    end else begin
      fresh_count_next = fresh_count;
    end
  end

  gld_tmr_reg #(
      .T(logic [CountW-1:0])
  ) u_tmr_fresh_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (fresh_count_next),
      .value   (fresh_count),
      .mismatch(fresh_mismatch)
  );

  // Returned-page pointers and count
  // The read and the write come late in the cycle, so the moved values are kept nets and the two
  // only select among them.
  assign read_pointer_up  = queue.read_pointer + 1'b1;
  assign queue_count_up   = queue.count + 1'b1;
  assign queue_count_down = queue.count - 1'b1;

  always_comb begin
    queue_next = queue;
    if (ram_write) begin
      queue_next.write_pointer = queue.write_pointer + 1'b1;
    end
    if (ram_read) begin
      queue_next.read_pointer = read_pointer_up;
    end
    case ({
      ram_write, ram_read
    })
      2'b10:   queue_next.count = queue_count_up;
      2'b01:   queue_next.count = queue_count_down;
      default: queue_next.count = queue.count;
    endcase
    queue_next.fetch_inflight = ram_read;
    if (rebuild) begin
      queue_next = '0;
    end
  end

  gld_tmr_reg #(
      .T(queue_t)
  ) u_tmr_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (queue_next),
      .value   (queue),
      .mismatch(queue_mismatch)
  );

  // Pages out, lost ones included
  always_comb begin
    if (rebuild) begin
      used_pages_next = '0;
    end else begin
      used_pages_next = used_pages + PageCountW'(grant_any) - PageCountW'(release_valid)
          - PageCountW'(returned_count) + PageCountW'(drop_pending) + PageCountW'(drain_pop);
    end
  end

  gld_tmr_reg #(
      .T(logic [PageCountW-1:0])
  ) u_tmr_used_pages (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (used_pages_next),
      .value   (used_pages),
      .mismatch(used_mismatch)
  );

  assign free_pages = (AllPages - fresh_count) + queue.count + CountW'(prefetch_count)
      + CountW'(queue.fetch_inflight) + CountW'(drop_pending) + CountW'(slot_count);

  // Quota, two register stages and a third for the pool total, so a decision sees counts up to
  // three cycles old
  assign guarantee = QuotaW'(cfg_now.guarantee_pages);

  assign guaranteed_total = PoolTotalW'(NumChips) * PoolTotalW'(guarantee);
  assign pool_size = (guaranteed_total >= PoolTotalW'(NumPages)) ? '0
      : PoolTotalW'(NumPages) - guaranteed_total;
  // Lost pages come out of the pool
  assign pool_free = (pool_size > pool_total + PoolTotalW'(loss.lost))
      ? pool_size - pool_total - PoolTotalW'(loss.lost) : '0;
  assign pool_free_scaled = ScaledW'(pool_free) << cfg_now.pool_alpha_log2;

  // Grant rule
  // The decision is only exact for a chip whose own count has not moved in the last three cycles,
  // and for a pool page only if no other pool page left in those cycles. We hold grants back
  // until both are true, and the writer waits meanwhile rather than cut a record.
  for (genvar chip = 0; chip < NumChips; chip++) begin : gen_grant_rule
    assign settled[chip] = (quota[chip].recent == '0);
    assign grant_eligible[chip] = quota[chip].quota_ok && settled[chip]
        && (quota[chip].below_guarantee || (pool.pool_recent == '0));
    assign quota_refused[chip] = !quota[chip].quota_ok && settled[chip];
    assign charged_up[chip] = quota[chip].charged + 1'b1;
    assign held_up[chip] = chains[chip].held + 1'b1;
    assign held_down[chip] = chains[chip].held - 1'b1;
    assign held_down_two[chip] = chains[chip].held - CountW'(2);
    assign kept[chip] = quota[chip].charged - abandon.amount;
    assign kept_up[chip] = kept[chip] + 1'b1;
    assign kept_down[chip] = kept[chip] - 1'b1;
    assign kept_down_two[chip] = kept[chip] - CountW'(2);
    assign charged_down[chip] = quota[chip].charged - 1'b1;
    assign charged_down_two[chip] = quota[chip].charged - CountW'(2);
  end

  assign pool_grant = grant_any && !quota[grant_index].below_guarantee;

  for (genvar chip = 0; chip < NumChips; chip++) begin : gen_uncharge
    assign release_uncharge[chip] = release_valid && (release_page.owner == ChipW'(chip));
    assign return_uncharge[chip]  = spare_return_valid[chip];
  end

  // Charged pages, pool use and decision per chip
  // A chip's release and its spare return can come in one cycle, so the count moves by two at
  // most. Its next values are kept nets, because synthesis otherwise folds the late grant and
  // uncharge into the adders, and these only select.
  always_comb begin
    pool_total_next = '0;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      // A stranded or abandoned charge leaves from register values, and a grant or a spare
      // return of the same cycle still moves the count by one. The grant selects last. A rebuild
      // comes with no grant and no return.
      if (rebuild) begin
        charged_stay[chip] = '0;
        charged_rise[chip] = '0;
        charged_fall[chip] = '0;
        charged_fall_two[chip] = '0;
      end else if (strand[chip]) begin
        charged_stay[chip] = chains[chip].held;
        charged_rise[chip] = held_up[chip];
        charged_fall[chip] = held_down[chip];
        charged_fall_two[chip] = held_down_two[chip];
      end else if (transfer[chip]) begin
        charged_stay[chip] = kept[chip];
        charged_rise[chip] = kept_up[chip];
        charged_fall[chip] = kept_down[chip];
        charged_fall_two[chip] = kept_down_two[chip];
      end else begin
        charged_stay[chip] = quota[chip].charged;
        charged_rise[chip] = charged_up[chip];
        charged_fall[chip] = charged_down[chip];
        charged_fall_two[chip] = charged_down_two[chip];
      end
      case ({
        page_grant[chip], release_uncharge[chip], return_uncharge[chip]
      })
        3'b100:                 quota_next[chip].charged = charged_rise[chip];
        3'b010, 3'b001, 3'b111: quota_next[chip].charged = charged_fall[chip];
        3'b011:                 quota_next[chip].charged = charged_fall_two[chip];
        default:                quota_next[chip].charged = charged_stay[chip];
      endcase
      quota_next[chip].recent = {
        quota[chip].recent[1:0],
        page_grant[chip] || release_uncharge[chip] || return_uncharge[chip] || strand[chip]
            || transfer[chip] || rebuild
      };
      quota_next[chip].below_guarantee = (quota[chip].charged < guarantee);
      if (quota[chip].charged >= guarantee) begin
        quota_next[chip].pool_used = quota[chip].charged - guarantee;
      end else begin
        quota_next[chip].pool_used = '0;
      end
      pool_total_next = pool_total_next + PoolTotalW'(quota[chip].pool_used);

      // Alpha is 2^POOL_ALPHA eighths. We compare eight times the pool pages with the free pool
      // pages shifted by POOL_ALPHA, so no divide is needed.
      quota_next[chip].quota_ok = quota[chip].below_guarantee
          || ((CompareW'(quota[chip].pool_used) << AlphaFractionW) < CompareW'(pool_free_scaled));
    end
  end

  for (genvar chip = 0; chip < NumChips; chip++) begin : gen_chip_quota
    gld_tmr_reg #(
        .T(chip_quota_t)
    ) u_tmr_quota (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (quota_next[chip]),
        .value   (quota[chip]),
        .mismatch(quota_mismatch[chip])
    );
  end

  assign pool_next.pool_total  = pool_total_next;
  assign pool_next.pool_recent = {pool.pool_recent[1:0], pool_grant};

  gld_tmr_reg #(
      .T(pool_t)
  ) u_tmr_pool (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (pool_next),
      .value   (pool),
      .mismatch(pool_mismatch)
  );

  assign pool_total  = pool.pool_total;

  // Writers' pages and stored chains
  assign spare_taken = spare_return_valid & spare_return_ready;

  always_comb begin
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      last_freed[chip] = release_valid && release_ready && release_page.last
          && (release_page.owner == ChipW'(chip));
      chains_next[chip].held = chains[chip].held + CountW'(page_grant[chip])
          - CountW'(spare_taken[chip]) - (chain_stored[chip] ? chain_pages[chip][CountW-1:0] : '0);
      chains_next[chip].stored = chains[chip].stored + EntryCountW'(chain_stored[chip])
          - EntryCountW'(last_freed[chip]) - EntryCountW'(chain_stranded[chip]);
    end
  end

  for (genvar chip = 0; chip < NumChips; chip++) begin : gen_chip_chains
    gld_tmr_reg #(
        .T(chip_chains_t)
    ) u_tmr_chains (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (chains_next[chip]),
        .value   (chains[chip]),
        .mismatch(chains_mismatch[chip])
    );
  end

  // Pages given up behind a broken link. Their charge moves to lost on the next cycle, and the
  // reader waits with another one until then.
  assign abandon_apply = abandon.valid;
  assign abandon_ready = !abandon.valid;

  // The owner and amount load on every cycle the register is empty and count only with the
  // valid bit, so the readers' late request steers that bit alone
  always_comb begin
    abandon_next = abandon;
    if (abandon_apply) begin
      abandon_next.valid = 1'b0;
    end
    if (abandon_ready) begin
      abandon_next.valid  = abandon_valid && (abandon_pages != '0);
      abandon_next.owner  = abandon_owner;
      abandon_next.amount = abandon_pages[CountW-1:0];
    end
  end

  gld_tmr_reg #(
      .T(abandon_t)
  ) u_tmr_abandon (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (abandon_next),
      .value   (abandon),
      .mismatch(abandon_mismatch)
  );

  // A chip with no stored chain and no page on its way back holds only its writer's pages, so
  // any charge beyond them is stranded. One chip moves per cycle, and the choice rests on
  // registers only, since the grant arrives late in the cycle. The release path must be empty,
  // as for the rebuild, because the owner of the page on it comes through the readers' round
  // robin too late for this decision.
  always_comb begin
    strand = '0;
    strand_any = 1'b0;
    transfer = '0;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      strand_ready[chip] = (chains[chip].stored == '0) && !abandon.valid && !loss.draining
          && !release_valid
          && !chain_stranded[chip]
          && (quota[chip].charged != chains[chip].held);
      if (strand_ready[chip] && !strand_any) begin
        strand[chip] = 1'b1;
        strand_any   = 1'b1;
      end
      transfer[chip] = abandon_apply && (abandon.owner == ChipW'(chip));
    end
  end

  // Idle: nothing stored, nothing held by a writer, nothing on its way back. A spare on its way
  // back or a chain being stored is still held, and a chain being stranded is still stored, so
  // registers alone decide.
  always_comb begin
    idle = reader_idle && !release_valid && !abandon.valid;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      idle = idle && (chains[chip].stored == '0) && (chains[chip].held == '0);
    end
  end

  assign rebuild = loss.draining && idle && !prefetch_valid && !queue.fetch_inflight
      && !drop_pending;

  // Lost count
  // Each candidate sum is formed from registers beside the strand decision, which only selects
  // one, to keep the compare, the priority and a carry chain out of series. A strand waits for
  // the abandon register to empty, so the two never move a charge on the same edge.
  assign lost_base = loss.lost + CountW'(drop_pending) + CountW'(drain_pop);
  assign lost_abandoned = lost_base + abandon.amount;

  for (genvar chip = 0; chip < NumChips; chip++) begin : gen_lost_stranded
    assign lost_stranded[chip] = lost_base + quota[chip].charged - chains[chip].held;
  end

  always_comb begin
    lost_moved = (strand_any || abandon_apply) ? '0 : lost_base;
    if (abandon_apply) begin
      lost_moved = lost_moved | lost_abandoned;
    end
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      if (strand[chip]) begin
        lost_moved = lost_moved | lost_stranded[chip];
      end
    end
  end

  always_comb begin
    loss_next = loss;
    if (rebuild) begin
      loss_next = '0;
    end else begin
      loss_next.lost = lost_moved;
      // Counts settle for three cycles after a rebuild, which also gives the registers time to
      // clear the reclaim request before it could start a second one
      if (!loss.hold) begin
        loss_next.hold = idle && ((loss.lost != '0) || reclaim) && (settled == '1);
      end

      // A writer can still be granted a page on the cycle the rebuild is asked for, because idle
      // comes from registers and the grant is late. We check idle again once grants are held,
      // and give up the attempt if that grant took the buffer out of idle.
      if (loss.hold && !loss.draining) begin
        loss_next.hold = idle;
        loss_next.draining = idle;
      end
    end
  end

  gld_tmr_reg #(
      .T(loss_t)
  ) u_tmr_loss (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (loss_next),
      .value   (loss),
      .mismatch(loss_mismatch)
  );

  always_comb begin
    lost_pages = '0;
    lost_pages[CountW-1:0] = loss.lost;
  end
  assign guarantee_at_risk = PoolTotalW'(loss.lost) > pool_size;

  assign tmr_mismatch = (chains_mismatch != '0) || abandon_mismatch || loss_mismatch
      || drop_mismatch || fresh_mismatch || queue_mismatch || used_mismatch
      || (quota_mismatch != '0) || pool_mismatch || grant_arb_mismatch || slot_arb_mismatch
      || prefetch_mismatch || (spare_slot_mismatch != '0);

`ifndef SYNTHESIS
  logic [PoolTotalW-1:0] charged_total;

  always_comb begin
    charged_total = '0;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      charged_total = charged_total + PoolTotalW'(quota[chip].charged);
    end
  end

  cfg_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cfg_now));

  grant_index_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_grant == (grant_any ? (FirstChip << grant_index) : '0));

  page_conservation_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_pages + free_pages == PageCountW'(NumPages));

  prefetch_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue.fetch_inflight |-> prefetch_in_ready);

  // The read ahead never counts on a pop that does not happen
  certain_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n) certain_pop |-> prefetch_pop);

  release_needs_used_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(used_pages) >= 32'(release_valid) + 32'(returned_count));

  returned_count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue.count <= AllPages);

  // Every page out is charged to exactly one chip
  for (genvar chip = 0; chip < NumChips; chip++) begin : g_chip_checks
    charge_no_underflow_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(quota[chip].charged) >= 32'(release_uncharge[chip]) + 32'(return_uncharge[chip]));

    // A writer returns a spare only once its slot is empty, and is never granted while it holds
    // one
    slot_free_at_return_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        spare_return_valid[chip] |-> !spare_slot[chip].valid && !page_grant[chip]);

    grant_decided_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        page_grant[chip] |-> quota[chip].quota_ok && settled[chip]);
  end

  charged_is_used_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      charged_total + PoolTotalW'(loss.lost) == PoolTotalW'(used_pages));

  for (genvar chip = 0; chip < NumChips; chip++) begin : g_chain_checks
    held_is_charged_a :
    assert property (@(posedge clk) disable iff (!rst_n) chains[chip].held <= quota[chip].charged);

    held_no_underflow_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        chain_stored[chip] |-> chain_pages[chip][CountW-1:0] <= chains[chip].held);

    stored_no_underflow_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        last_freed[chip] || chain_stranded[chip] |-> chains[chip].stored != '0);
  end

  strand_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(strand_any && abandon_apply));

  abandon_within_charge_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      abandon_apply |-> abandon.amount <= quota[abandon.owner].charged);

  idle_implies_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> (spare_return_valid == '0) && (chain_stored == '0) && (chain_stranded == '0));

  // The drain keeps its idle condition, since no grant is made while it runs
  drain_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) loss.draining |-> loss.hold);

  drain_stays_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) loss.draining |-> idle);

  pool_grants_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) pool_grant |-> pool.pool_recent == '0);

  // The pool never goes past its size while the guarantee stays as it was at reset
  logic [PoolTotalW-1:0] pool_held;
  logic guarantee_moved;

  always_comb begin
    pool_held = '0;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      if (quota[chip].charged > guarantee) begin
        pool_held = pool_held + PoolTotalW'(quota[chip].charged - guarantee);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guarantee_moved <= 1'b0;
    end else if ($changed(cfg_now.guarantee_pages)) begin
      guarantee_moved <= 1'b1;
    end
  end

  pool_within_size_a :
  assert property (@(posedge clk) disable iff (!rst_n) !guarantee_moved && !$changed(
      cfg_now.guarantee_pages
  ) |-> pool_held <= pool_size);

  release_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !release_ready |=> release_valid && $stable(
      release_page
  ));

  // A waiting spare goes into the FIFO on a cycle without a release unless its chip asks for a
  // page it may be granted
  slot_served_a :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_request != '0) |-> slot_write_any);

  // A page leaves its slot once
  slot_single_use_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot_write_any && grant_any && own_spare && (slot_index == grant_index)));
`endif

endmodule
