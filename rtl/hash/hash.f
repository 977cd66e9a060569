rtl/hash/arr_hash_pkg.sv
