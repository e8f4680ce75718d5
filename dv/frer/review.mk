# Installs over the life of an s_gen frame, and STRIP writes while frames wait for m_rcv
$(eval $(call frtb_test,review-gen-install-short,review_gen_install_short,481,))
$(eval $(call frtb_test,review-gen-install-limit,review_gen_install_limit,482,))
$(eval $(call frtb_test,review-gen-install-max,review_gen_install_max,483,))
$(eval $(call frtb_test,review-strip-wait,review_strip_wait,484,))
$(eval $(call frtb_test,review-strip-wait-on,review_strip_wait_on,485,))
$(eval $(call frtb_test,review-strip-take,review_strip_take,486,))
$(eval $(call frtb_test,review-strip-take-on,review_strip_take_on,487,))
$(eval $(call frtb_test,review-gen-default,review_gen_default,488,))
