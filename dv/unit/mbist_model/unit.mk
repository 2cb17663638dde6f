# hand-worked cases of the memory BIST model, without RTL
UNIT_TESTS += unit-mbist-model
.PHONY: unit-mbist-model
MBIST_MODEL_CHECK = $(BUILD)/unit_mbist_model/unit_mbist_model

$(MBIST_MODEL_CHECK): dv/model/mbist_model.cpp dv/model/mbist_model.h dv/unit/mbist_model/main.cpp
	mkdir -p $(@D)
	$(CXX) -std=c++17 -O1 -Wall -Wextra -Werror -Idv/model dv/model/mbist_model.cpp dv/unit/mbist_model/main.cpp -o $@

unit-mbist-model: $(MBIST_MODEL_CHECK)
	$(MBIST_MODEL_CHECK)
