rtl/hsr_parse/tbr_hsr_parse.sv
