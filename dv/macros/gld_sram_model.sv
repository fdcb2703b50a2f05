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

    delay_tied_a :
    assert property (@(posedge port_clk[port]) port_delay[port] === 1'b1);

    bist_off_a :
    assert property (@(posedge port_clk[port]) port_bist_enable[port] === 1'b0);
  end

endmodule
