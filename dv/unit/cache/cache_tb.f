-f rtl/vtnr.f
dv/unit/cache/tb_cache.sv
