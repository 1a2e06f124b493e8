# Ordering models (the build folder is relative to the repository root)

BUILD ?= build/model

.PHONY: model
model:
	sh run.sh $(BUILD)
