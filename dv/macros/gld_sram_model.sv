// Behavioral core of the SG13G2 SRAM macros, simulation only
//
// Each port does a masked write, a read, or a write-through on its own
// clock. Read data holds on a no-operation cycle, as in the datasheet, and
// goes to X where a control or address input is unknown. The two ports do
// not see each other, and the wrappers flag a read and a write of one
// address in the same cycle, whose outcome the macros leave undefined.
module gld_sram_model #(
    parameter int unsigned WORDS = 512,
    parameter int unsigned BITS = 16,
    parameter int unsigned PORTS = 2
) (
    input  logic [PORTS-1:0]                    port_clk,
    input  logic [PORTS-1:0]                    port_enable,
    input  logic [PORTS-1:0]                    port_write,
    input  logic [PORTS-1:0]                    port_read,
    input  logic [PORTS*$clog2(WORDS)-1:0]     port_address,
    input  logic [PORTS*BITS-1:0]              port_write_data,
    input  logic [PORTS*BITS-1:0]              port_bit_mask,
    input  logic [PORTS-1:0]                    port_delay,
    input  logic [PORTS-1:0]                    port_bist_enable,
    output logic [PORTS*BITS-1:0]              port_read_data
);

  logic [BITS-1:0] storage [WORDS];

  localparam int unsigned AddressWidth = $clog2(WORDS);

`ifndef SYNTHESIS
  // Upset injection, called by the testbench through hierarchical paths.
  // A word is unread from its write until its next read. A watched word
  // reports its next read or write once.
  bit unread  [WORDS];
  bit written [WORDS];
  bit watched [WORDS];
  bit log_writes;
  int last_read;
  longint unsigned writes;
  longint unsigned write_number [WORDS];
  int watched_reads[$];
  int watched_writes[$];
  int write_log[$];
  logic [BITS-1:0] write_mask_log[$];

  // The address of the latest read, or -1
  function automatic int last_read_address();
    return last_read;
  endfunction

  function automatic bit is_unread(logic [AddressWidth-1:0] address);
    return unread[address];
  endfunction

  // Whether the latest write of `later` came on a later edge than the latest
  // write of `earlier`
  function automatic bit written_after(logic [AddressWidth-1:0] later, logic [AddressWidth-1:0] earlier);
    return write_number[later] > write_number[earlier];
  endfunction

  function automatic int unread_count();
    int n = 0;
    foreach (unread[a]) n += int'(unread[a]);
    return n;
  endfunction

  // A random unread word, or -1
  function automatic int pick_unread();
    int n = unread_count();
    int k;
    if (n == 0) return -1;
    k = $urandom_range(n - 1);
    foreach (unread[a]) begin
      if (!unread[a]) continue;
      if (k == 0) return a;
      k--;
    end
    return -1;
  endfunction

  function automatic logic [BITS-1:0] peek(logic [AddressWidth-1:0] address);
    return storage[address];
  endfunction

  function automatic void flip(logic [AddressWidth-1:0] address, logic [BITS-1:0] mask);
    storage[address] = storage[address] ^ mask;
  endfunction

  function automatic void watch(logic [AddressWidth-1:0] address);
    watched[address] = 1'b1;
  endfunction

  function automatic void set_write_log(bit on);
    log_writes = on;
    write_log.delete();
    write_mask_log.delete();
  endfunction

  // Columns ever set in a word written since time zero
  function automatic logic [BITS-1:0] written_columns();
    logic [BITS-1:0] columns = '0;
    foreach (written[a]) if (written[a]) columns |= storage[a];
    return columns;
  endfunction

  function automatic bit take_read(output int address);
    address = -1;
    if (watched_reads.size() == 0) return 0;
    address = watched_reads.pop_front();
    return 1;
  endfunction

  function automatic bit take_write(output int address);
    address = -1;
    if (watched_writes.size() == 0) return 0;
    address = watched_writes.pop_front();
    return 1;
  endfunction

  function automatic void clear_tracking();
    foreach (unread[a]) begin
      unread[a] = 1'b0;
      watched[a] = 1'b0;
    end
    watched_reads.delete();
    watched_writes.delete();
    write_log.delete();
    write_mask_log.delete();
  endfunction

  // Power-up contents for the tests that start from random SRAM bits
  initial begin
    last_read = -1;
    if ($test$plusargs("sram_random_fill")) begin
      foreach (storage[a]) begin
        for (int unsigned b = 0; b < BITS; b++) storage[a][b] = 1'($urandom_range(1));
      end
      $display("%m: %0d words of random bits", WORDS);
    end
  end
`endif

  for (genvar port = 0; port < PORTS; port++) begin : gen_port
    logic [AddressWidth-1:0] address;
    logic [BITS-1:0]         write_data;
    logic [BITS-1:0]         bit_mask;
    logic [BITS-1:0]         read_data;
    logic [BITS-1:0]         merged_word;

    assign address = port_address[port*AddressWidth+:AddressWidth];
    assign write_data = port_write_data[port*BITS+:BITS];
    assign bit_mask = port_bit_mask[port*BITS+:BITS];
    assign port_read_data[port*BITS+:BITS] = read_data;
    assign merged_word = (storage[address] & ~bit_mask) | (write_data & bit_mask);

    // Plain always, because both ports write the one array
    always @(posedge port_clk[port]) begin
      if ($isunknown(port_enable[port])) begin
        read_data <= 'x;
      end else if (port_enable[port]) begin
        if ($isunknown({port_write[port], port_read[port], address})) begin
          read_data <= 'x;
        end else begin
          if (port_write[port]) begin
            storage[address] <= merged_word;
          end
          if (port_read[port]) begin
            read_data <= port_write[port] ? merged_word : storage[address];
          end
        end
      end
    end

`ifndef SYNTHESIS
    // Tracking for injection, on the same accesses. A write-through leaves
    // the word read.
    always @(posedge port_clk[port]) begin
      if (port_enable[port] === 1'b1 && !$isunknown({port_write[port], port_read[port], address})) begin
        if (port_write[port]) begin
          if (watched[address]) watched_writes.push_back(int'(address));
          if (log_writes) write_log.push_back(int'(address));
          if (log_writes) write_mask_log.push_back(bit_mask);
          writes <= writes + 1;
          write_number[address] <= writes + 1;
          written[address] <= 1'b1;
          watched[address] <= 1'b0;
          unread[address] <= !port_read[port];
        end else if (port_read[port]) begin
          if (watched[address]) watched_reads.push_back(int'(address));
          last_read <= int'(address);
          watched[address] <= 1'b0;
          unread[address] <= 1'b0;
        end
      end
    end
`endif

    delay_tied_a :
    assert property (@(posedge port_clk[port]) port_delay[port] === 1'b1);

    bist_off_a :
    assert property (@(posedge port_clk[port]) port_bist_enable[port] === 1'b0);
  end

endmodule
