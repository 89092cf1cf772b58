-F ../rtl/ydm_files.f
../rtl/prim/ydm_ram_regfile_asap7.sv
