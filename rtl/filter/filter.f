rtl/filter/gld_hit_filter.sv
