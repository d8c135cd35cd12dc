+incdir+rtl/pkg
rtl/pkg/oq_pkg.sv
