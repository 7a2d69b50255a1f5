-f dv/phc/tb.f
dv/phc_text/tb_phc_text.sv
