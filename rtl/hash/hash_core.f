rtl/common/arr_pkg.sv
rtl/hash/arr_hash_pkg.sv
rtl/hash/arr_hash_core.sv
