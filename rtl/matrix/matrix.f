rtl/matrix/oq_pixel.sv
rtl/matrix/oq_superpixel.sv
rtl/matrix/oq_token_ring.sv
rtl/matrix/oq_station_checks.sv
rtl/matrix/oq_column.sv
