rtl/gsk_pkg.sv
rtl/common/gsk_hash_pkg.sv
rtl/dedup/gsk_dedup_pkg.sv
dv/unit/exact/tb_gsk_hash.sv
