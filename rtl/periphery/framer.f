rtl/periphery/oq_scrambler.sv
rtl/periphery/oq_gearbox.sv
rtl/periphery/oq_label_queue.sv
rtl/periphery/oq_framer_tokens.sv
rtl/periphery/oq_framer_packer.sv
rtl/periphery/oq_framer_lane.sv
rtl/periphery/oq_framer.sv
