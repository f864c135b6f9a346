+define+UMT_BUILD_SMALL
-f rtl/umt_large.f
