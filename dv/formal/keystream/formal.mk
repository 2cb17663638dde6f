# unbounded, one task per engine
$(eval $(call sby_proof,keystream,counter fifo,600))
