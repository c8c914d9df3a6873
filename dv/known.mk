# Known issues of the unit test folders

KNOWN_ROOT  := $(abspath $(ROOT))
TEST_FOLDER ?= $(patsubst $(KNOWN_ROOT)/dv/%,%,$(CURDIR))

# Run one test as $(KNOWN_RUN) <test> <command>. Its failure is forgiven when dv/known_issues.txt lists
# "<folder> <test> <reason>", with the folder named as unit/<name>.
KNOWN_RUN = bash $(KNOWN_ROOT)/dv/run_test.sh $(TEST_FOLDER)
