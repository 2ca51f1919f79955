+incdir+dv/common
+incdir+rtl/pkg
rtl/pkg/mo_pkg.sv
rtl/mo_ofdma_rtt_arbiter.sv
