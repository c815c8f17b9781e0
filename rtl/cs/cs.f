rtl/cs/sn_cs_pkg.sv
rtl/cs/sn_cs_block.sv
rtl/cs/sn_cs_generator.sv
rtl/cs/sn_cs_fetch.sv
rtl/cs/sn_cs_engine.sv
rtl/cs/sn_cs_code_ram.sv
rtl/cs/sn_cs.sv
