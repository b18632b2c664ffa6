-F ../../rtl/common.f
-F ../../rtl/hdr/nv_hdr.f
tb_nv_hdr.sv
hdr_fault_check.sv
