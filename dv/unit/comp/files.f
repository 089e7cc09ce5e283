-Irtl/include
-y rtl/common
-y rtl/ulp
+libext+.v
rtl/ulp/cqf_ulp_comp.v
dv/model/cqf_bfp.c
dv/unit/comp/tb_comp.sv
