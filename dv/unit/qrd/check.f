rtl/tgl_qrd_check.sv
