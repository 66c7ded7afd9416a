rtl/dedup/gsk_dedup_pkg.sv
rtl/dedup/gsk_dedup_bloom.sv
rtl/dedup/gsk_dedup_gen.sv
rtl/dedup/gsk_dedup_store.sv
rtl/dedup/gsk_dedup_table.sv
rtl/dedup/gsk_dedup_report.sv
rtl/dedup/gsk_dedup.sv
