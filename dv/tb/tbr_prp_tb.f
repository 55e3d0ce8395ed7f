-f rtl/tbr_prp.f
-f dv/tb/tbr_tb_files.f
dv/sva/tbr_proof_sva.sv
