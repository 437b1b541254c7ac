-f dv/top/tb_top_small.f
