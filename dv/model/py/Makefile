PYTHON ?= python3

.PHONY: all rrc gardner farrow mer apsk cum chain tables cyc hint check start

all: rrc gardner farrow tables cum chain cyc hint apsk mer check start

rrc:
	$(PYTHON) tkd_float_demod.py rrc

gardner:
	$(PYTHON) tkd_float_demod.py gardner

farrow:
	$(PYTHON) tkd_float_demod.py farrow

mer:
	$(PYTHON) tkd_float_demod.py mer

apsk:
	$(PYTHON) tkd_float_demod.py apsk

tables:
	$(PYTHON) tkd_float_cum.py tables

cum:
	$(PYTHON) tkd_float_cum.py 100 4096

chain:
	$(PYTHON) tkd_float_cum.py chain 10 15
	$(PYTHON) tkd_float_cum.py chain 10 11

cyc:
	$(PYTHON) tkd_float_cyc.py rate 300

hint:
	$(PYTHON) tkd_float_cyc.py hint 60

check:
	$(PYTHON) tkd_float_check.py 4000

start:
	$(PYTHON) tkd_float_start.py phase 1000
	$(PYTHON) tkd_float_start.py loop 100
