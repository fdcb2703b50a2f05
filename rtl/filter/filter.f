rtl/filter/gld_hit_filter.sv
rtl/filter/gld_hot_pixel_cam.sv
