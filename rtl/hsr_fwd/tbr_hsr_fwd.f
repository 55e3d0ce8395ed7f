rtl/hsr_fwd/tbr_hsr_fwd.sv
