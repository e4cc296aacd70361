+define+FRAMER_HELD_STRESS
-f dv/unit/framer/tb_framer_large.f
