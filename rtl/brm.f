+incdir+rtl
-f rtl/brm_frontend.f
-f rtl/brm_regionizer.f
-f rtl/brm_pf_front.f
-f rtl/brm_pipe.f
-f rtl/brm_tm.f
-f rtl/brm_ctrl.f
-f rtl/brm_object.f
rtl/brm_instance.v
rtl/brm_top.v
