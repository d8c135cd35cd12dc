rtl/eoc/oq_eoc.sv
