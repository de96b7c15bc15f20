../../../rtl/mdr_recip.sv
tb_recip.sv
