rtl/hash/arr_hash_pkg.sv
rtl/hash/arr_hash_core.sv
rtl/hash/arr_hash_contexts.sv
rtl/hash/arr_hash_dispatch.sv
rtl/hash/arr_hash_result.sv
rtl/hash/arr_hash.sv
