+define+BFT_ASAP7_MACROS
+define+BFT_TB_FULL
-f dv/top/tb_top.f
-f rtl/lib/macros/bft_macros.f
