rtl/sa/arr_sa_pkg.sv
rtl/sa/arr_sa_ecc_ram.sv
rtl/sa/arr_sa_gf_mul.sv
rtl/sa/arr_sa_keys.sv
rtl/sa/arr_sa_unwrap.sv
rtl/sa/arr_sa_store.sv
rtl/sa/arr_sa_tags.sv
rtl/sa/arr_sa_poison.sv
rtl/sa/arr_sa_lookup.sv
rtl/sa/arr_sa_victim.sv
rtl/sa/arr_sa_record.sv
rtl/sa/arr_sa_events.sv
rtl/sa/arr_sa_evict.sv
rtl/sa/arr_sa_table_write.sv
rtl/sa/arr_sa_fill_reads.sv
rtl/sa/arr_sa_mark_wait.sv
rtl/sa/arr_sa_hmac.sv
rtl/sa/arr_sa_engine.sv
rtl/sa/arr_sa_fill.sv
rtl/sa/arr_sa.sv
rtl/sa/arr_sa_checker.sv
rtl/sa/arr_sa_lookup_checker.sv
rtl/sa/arr_sa_unwrap_checker.sv
rtl/sa/arr_sa_fill_reads_checker.sv
rtl/sa/arr_sa_mark_wait_checker.sv
rtl/sa/arr_sa_hmac_checker.sv
