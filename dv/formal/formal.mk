.PHONY: formal

formal:
	dv/formal/run.sh $(BUILD)/formal
