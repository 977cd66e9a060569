-f rtl/common/common.f
-f rtl/drbg/drbg.f
-f rtl/host/host.f
-f rtl/sched/sched.f
-f rtl/dma/dma.f
-f rtl/hash/hash.f
-f rtl/sa/sa.f
-f rtl/pka/pka.f
-f rtl/chacha/chacha.f
-f rtl/esp/esp.f
-f rtl/aes/aes.f
-f rtl/err/err.f
rtl/top/arr_top.sv
