rtl/esp/arr_esp_pkg.sv
rtl/esp/arr_esp_ip_fixup.sv
rtl/esp/arr_esp_hdr_fetch.sv
rtl/esp/arr_esp_parse.sv
rtl/esp/arr_esp_replay.sv
rtl/esp/arr_esp_classes.sv
rtl/esp/arr_esp_classes_checker.sv
rtl/esp/arr_esp_dispatch.sv
rtl/esp/arr_esp_commit.sv
rtl/esp/arr_esp_commit_checker.sv
rtl/esp/arr_esp_packer.sv
rtl/esp/arr_esp_ingress.sv
rtl/esp/arr_esp_hmac_chains.sv
rtl/esp/arr_esp_hmac_chains_checker.sv
rtl/esp/arr_esp_hmac_aes.sv
rtl/esp/arr_esp_hmac_aes_checker.sv
rtl/esp/arr_esp_hmac.sv
rtl/esp/arr_esp_hmac_checker.sv
rtl/esp/arr_esp_egress.sv
rtl/esp/arr_esp_egress_checker.sv
rtl/esp/arr_esp.sv
rtl/esp/arr_esp_checker.sv
rtl/esp/arr_esp_dispatch_checker.sv
