dv/unit/sorter/tb_sorter_pool.sv
