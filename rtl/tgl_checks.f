rtl/tgl_ram_sp_check.sv
