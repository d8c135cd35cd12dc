rtl/periphery/oq_trigger_buffer.sv
rtl/periphery/oq_trigger_queue.sv
rtl/periphery/oq_trigger_reader.sv
rtl/periphery/oq_trigger_defer.sv
rtl/periphery/oq_trigger.sv
