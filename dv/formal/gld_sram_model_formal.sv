// SRAM core for proofs: the simulation model's behavior without its X checks
module gld_sram_model #(
    parameter int unsigned WORDS = 512,
    parameter int unsigned BITS = 16,
    parameter int unsigned PORTS = 2
) (
    input  logic [PORTS-1:0]                port_clk,
    input  logic [PORTS-1:0]                port_enable,
    input  logic [PORTS-1:0]                port_write,
    input  logic [PORTS-1:0]                port_read,
    input  logic [PORTS*$clog2(WORDS)-1:0] port_address,
    input  logic [PORTS*BITS-1:0]          port_write_data,
    input  logic [PORTS*BITS-1:0]          port_bit_mask,
    input  logic [PORTS-1:0]                port_delay,
    input  logic [PORTS-1:0]                port_bist_enable,
    output logic [PORTS*BITS-1:0]          port_read_data
);

  localparam int unsigned AddressWidth = $clog2(WORDS);

  logic [BITS-1:0] storage [WORDS];

  // One clock drives every port in this design
  for (genvar port = 0; port < PORTS; port++) begin : gen_port
    logic [AddressWidth-1:0] address;
    logic [BITS-1:0] write_data;
    logic [BITS-1:0] bit_mask;
    logic [BITS-1:0] read_data;

    assign address = port_address[port*AddressWidth+:AddressWidth];
    assign write_data = port_write_data[port*BITS+:BITS];
    assign bit_mask = port_bit_mask[port*BITS+:BITS];
    assign port_read_data[port*BITS+:BITS] = read_data;

    always @(posedge port_clk[0]) begin
      if (port_enable[port] && port_write[port]) begin
        storage[address] <= (storage[address] & ~bit_mask) | (write_data & bit_mask);
      end
      if (port_enable[port] && port_read[port]) begin
        read_data <= storage[address];
      end
    end
  end

endmodule
