--top-module sj_top
+incdir+rtl/chk
