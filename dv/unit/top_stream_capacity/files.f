-f dv/top/tb_top_large.f
