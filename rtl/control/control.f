rtl/control/oq_fastcmd.sv
rtl/control/oq_i2c_target.sv
rtl/control/oq_regfile.sv
rtl/control/oq_cfg_master.sv
rtl/control/oq_pulse_seq.sv
rtl/control/oq_slowctrl.sv
rtl/control/oq_bridge.sv
