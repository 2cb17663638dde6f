UNIT_TESTS += unit-auth
.PHONY: unit-auth

AUTH_SOURCES = rtl/bfs_pkg.sv rtl/bfs_gf_mul.sv rtl/bfs_rs_syndrome.sv rtl/bfs_gf_inv.sv rtl/bfs_rs_solver.sv \
  rtl/bfs_rs_chien.sv rtl/bfs_rs_forney.sv rtl/bfs_otp_ctrl.sv rtl/bfs_repair_slots.sv rtl/bfs_rs_decoder.sv rtl/bfs_keystore.sv \
  rtl/bfs_entropy_draw.sv rtl/bfs_auth.sv rtl/bfs_aes_sbox.sv rtl/bfs_aes.sv rtl/bfs_aes_arbiter.sv rtl/bfs_cmac.sv \
  dv/unit/auth/bfs_auth_tb.sv dv/unit/auth/main.cpp
$(eval $(call model,unit_auth,bfs_auth_tb,$$(AUTH_SOURCES),-CFLAGS -I$(ROOT)/dv/unit/syndrome))

unit-auth: build-unit_auth
	$(BUILD)/unit_auth/unit_auth
