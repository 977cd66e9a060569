rtl/host/arr_host_pkg.sv
rtl/host/arr_host_axil.sv
rtl/host/arr_host_global.sv
rtl/host/arr_host_drbg.sv
rtl/host/arr_host_ring.sv
rtl/host/arr_host_rings.sv
rtl/host/arr_host_rings_checker.sv
rtl/host/arr_host_fetch.sv
rtl/host/arr_host_fetch_checker.sv
rtl/host/arr_host_msg.sv
rtl/host/arr_host.sv
rtl/host/arr_host_checker.sv
