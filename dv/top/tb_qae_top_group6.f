// Built with group 5
-f dv/top/tb_qae_top_group5.f
