# Protocol models
OUT ?= ../build/model

.PHONY: all notify credit clean

all: notify credit

# A finished notification run enables only its no-op terminal rule, so any
# state with no enabled rule is a deadlock
notify:
	DEADLOCK=stuck ./check.sh notify.m notify $(OUT)

# The credit model runs in four configurations, one per kind of link event
# and one with allocation changes, because all of them together take far
# more than five minutes
credit:
	./check.sh credit.m credit_recovery $(OUT) MaxRecovery=1 MaxDown=0 MaxLoss=0 BufDepth=2
	./check.sh credit.m credit_down $(OUT) MaxRecovery=0 MaxDown=1 MaxLoss=0
	./check.sh credit.m credit_loss $(OUT) MaxRecovery=0 MaxDown=0 MaxLoss=1
	./check.sh credit.m credit_realloc $(OUT) MaxRecovery=0 MaxDown=0 MaxLoss=0 MaxPoison=0 Realloc=1 Dedicated=2 MaxIdle=1

clean:
	rm -rf $(OUT)
