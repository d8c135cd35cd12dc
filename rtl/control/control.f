rtl/control/oq_fastcmd.sv
