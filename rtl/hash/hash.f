rtl/hash/arr_hash_pkg.sv
rtl/hash/arr_hash_core.sv
rtl/hash/arr_hash_core_checker.sv
rtl/hash/arr_hash_contexts.sv
rtl/hash/arr_hash_dispatch.sv
rtl/hash/arr_hash_dispatch_checker.sv
rtl/hash/arr_hash_result.sv
rtl/hash/arr_hash_result_checker.sv
rtl/hash/arr_hash_requests.sv
rtl/hash/arr_hash.sv
rtl/hash/arr_hash_checker.sv
