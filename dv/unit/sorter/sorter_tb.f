dv/formal/sorter/sorter_order_sva.sv
dv/unit/sorter/tb_sorter.sv
