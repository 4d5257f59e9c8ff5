-f rtl/ero_top.f
-f dv/tb/tb_top_env.f
