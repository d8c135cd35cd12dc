dv/formal/chain/chain_sva.sv
dv/formal/chain/chain_sp_sva.sv
dv/unit/chain/tb_chain.sv
