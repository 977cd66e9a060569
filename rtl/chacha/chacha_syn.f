-f rtl/common/common.f
-f rtl/chacha/chacha.f
