-f rtl/common/models/models.f
-f rtl/klt_isp.f
