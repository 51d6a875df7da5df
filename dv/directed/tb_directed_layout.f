+define+BFT_ASAP7_MACROS
+define+BFT_TB_LAYOUT
-f dv/directed/tb_directed.f
-f rtl/lib/macros/bft_macros.f
