# Reads whose PWDATA changes between the setup and access phases

READ_PWDATA_SMALL := small_enable
READ_PWDATA_LARGE := large_start_read_out

$(foreach case,$(READ_PWDATA_SMALL),$(eval $(call TOP_TEST,$(case),small,_read_pwdata,+read_pwdata_change=$(SEED))))
$(foreach case,$(READ_PWDATA_LARGE),$(eval $(call TOP_TEST,$(case),large,_read_pwdata,+read_pwdata_change=$(SEED))))
