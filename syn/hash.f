-f rtl/common/common.f
-f rtl/hash/hash.f
