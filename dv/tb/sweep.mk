.PHONY: top-sweep-full top-random-full top-neighbour-full top-neighbour-wide-full

# Long variants of the configuration sweep and the random test, outside CI
top-sweep-full: tb-top
	python3 $(ROOT)/dv/scripts/shard.py --name top-sweep-full --shards 8 --jobs $(JOBS) --bin $(TB_TOP_BIN) \
	  --test sweep --seed 3000 -- --relock=1 --interferer=1 --noise_us=40

top-random-full: tb-top
	@mkdir -p $(ROOT)/build/logs/random; failed=0; \
	for seed in $$(seq 9001 9020); do \
	  log=$(ROOT)/build/logs/random/$$seed.log; \
	  $(TB_TOP_BIN) --test random --name top-random-$$seed --seed $$seed --packets 80 > $$log 2>&1 || failed=$$((failed + 1)); \
	  tail -n 1 $$log; \
	done; \
	echo "top-random-full: $$failed of 20 seeds failed"; test $$failed -eq 0

# Neighbour guard at 40, 80 and 160 MHz with every primary, one placement a shard
top-neighbour-full: tb-top
	python3 $(ROOT)/dv/scripts/shard.py --name top-neighbour-full --shards 14 --jobs $(JOBS) --bin $(TB_TOP_BIN) \
	  --test neighbour-all --seed 4000

# Wide neighbours at the transmit mask next to every primary, 1 ms each
top-neighbour-wide-full: tb-top
	python3 $(ROOT)/dv/scripts/shard.py --name top-neighbour-wide-full --shards 8 --jobs $(JOBS) --bin $(TB_TOP_BIN) \
	  --test neighbour-wide-all --seed 4100
