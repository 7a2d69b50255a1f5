rtl/elt_pkg.sv
rtl/elt_ram_sp.sv
rtl/elt_clock_gate.sv
rtl/elt_log_packer.sv
rtl/elt_log_engine.sv
rtl/elt_log_reader.sv
rtl/elt_log_moderation.sv
rtl/elt_log_dma.sv
dv/common/elt_axi_mem.sv
dv/common/fakeram7_256x256.sv
dv/common/ICGx1_ASAP7_75t_R.sv
dv/log_dma/tb_log_dma.sv
