# Accuracy study and CRC cross-check

PYTHON ?= python3
JOBS ?= $(shell nproc)

.PHONY: run crc

run:
	$(PYTHON) accuracy.py --jobs $(JOBS)

crc:
	$(PYTHON) crc_check.py
