# Reference model self-tests and the numerics check of the specification. From the repository root:
#   make -f dv/model/model.mk test        self-tests of the model
#   make -f dv/model/model.mk numerics    model data sets against float64 attention

MODEL_BUILD ?= build/model_tb
NUMERICS_BUILD ?= build/numerics
CXX ?= g++
PYTHON ?= python3

MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -pthread -Idv/model
MODEL_LIB_SRCS := dv/model/bza_model.cpp dv/model/bza_numerics.cpp
MODEL_HEADERS := $(wildcard dv/model/*.h)
NUMERICS_SETS := zero_mean positive

.PHONY: model-selftest model-numerics model-clean

$(MODEL_BUILD)/test_model: dv/model/test_model.cpp $(MODEL_LIB_SRCS) $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ dv/model/test_model.cpp $(MODEL_LIB_SRCS) -lquadmath

$(MODEL_BUILD)/numerics_driver: dv/model/numerics_driver.cpp $(MODEL_LIB_SRCS) $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(MODEL_CXXFLAGS) -o $@ dv/model/numerics_driver.cpp $(MODEL_LIB_SRCS)

model-selftest: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model

# the checks of the written sets are independent, so a parallel make runs them side by side
NUMERICS_AGAINST := $(NUMERICS_SETS:%=numerics-%-against-split)
NUMERICS_SPLIT := $(NUMERICS_SETS:%=numerics-%-split)

.PHONY: numerics-data numerics-tables $(NUMERICS_AGAINST) $(NUMERICS_SPLIT)

numerics-data: $(MODEL_BUILD)/numerics_driver
	$(MODEL_BUILD)/numerics_driver $(NUMERICS_BUILD)

numerics-tables: numerics-data
	$(PYTHON) dv/numerics/check_numerics.py --tables $(NUMERICS_BUILD)/tables

$(NUMERICS_AGAINST): numerics-%-against-split: numerics-data
	$(PYTHON) dv/numerics/check_numerics.py $(NUMERICS_BUILD)/$*/unsplit --split $(NUMERICS_BUILD)/$*/split

$(NUMERICS_SPLIT): numerics-%-split: numerics-data
	$(PYTHON) dv/numerics/check_numerics.py $(NUMERICS_BUILD)/$*/split

model-numerics: numerics-tables $(NUMERICS_AGAINST) $(NUMERICS_SPLIT)

model-clean:
	rm -rf $(MODEL_BUILD) $(NUMERICS_BUILD)

# short names when this file is the makefile
ifeq ($(firstword $(MAKEFILE_LIST)),dv/model/model.mk)
.PHONY: test numerics clean
test: model-selftest
numerics: model-numerics
clean: model-clean
endif
