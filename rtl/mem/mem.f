rtl/mem/gld_ram_1p.sv
rtl/mem/gld_ram_2p.sv
