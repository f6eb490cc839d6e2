# Team tool commands, included by the Makefile

SIM        ?= poppy sim
VERILATE   ?= poppy verilate
ELAB_LINT  ?= gatesyn lint --rules chip --no-latches
SYNTH      ?= gatesyn
EQCHECK    ?= eqcheck
PNR        ?= laypnr
