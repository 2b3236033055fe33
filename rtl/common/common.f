-f rtl/common/cells.f
rtl/common/fbk_twiddle_table.sv
rtl/common/fbk_twiddle_rom.sv
