-f rtl/common/common.f
-f rtl/pka/pka.f
