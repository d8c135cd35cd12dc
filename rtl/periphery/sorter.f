rtl/periphery/oq_merge_node.sv
rtl/periphery/oq_merge.sv
rtl/periphery/oq_secded_enc.sv
rtl/periphery/oq_secded_dec.sv
rtl/periphery/oq_sorter_pool.sv
rtl/periphery/oq_sorter_release.sv
rtl/periphery/oq_sorter_slots.sv
rtl/periphery/oq_sorter.sv
