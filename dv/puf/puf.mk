PUF_MONTECARLO_SOURCES = $(addprefix $(ROOT)/dv/model/,bfs_model.cpp lbist_model.cpp core_model.cpp wrapper_model.cpp \
  complex_model.cpp mbist_model.cpp \
  scan_model.cpp puf_model.cpp) $(ROOT)/dv/puf/montecarlo.cpp

# binomial failure tables against the specification, and boots of the model's fuzzy extractor
.PHONY: measure-puf-failure
measure-puf-failure:
	mkdir -p $(BUILD)/puf
	g++ -O2 -std=c++17 -I$(ROOT)/dv/model $(PUF_MONTECARLO_SOURCES) -o $(BUILD)/puf/montecarlo -lcrypto
	$(BUILD)/puf/montecarlo > $(BUILD)/puf/montecarlo.txt
	python3 dv/puf/failure_table.py --monte-carlo $(BUILD)/puf/montecarlo.txt
