// Checker rule counts

#include <cstdint>
#include <map>
#include <string>

// One table for the whole run. The tile library and the testbench around it are separate
// models, so a package variable would give each tile a table of its own.
static std::map<std::string, uint64_t>& rule_counts() {
    static std::map<std::string, uint64_t> counts;
    return counts;
}

// Count one event of a rule
extern "C" void bn_chk_count(const char* rule) { rule_counts()[rule]++; }

// Read the count of a rule
extern "C" uint64_t bn_chk_total(const char* rule) {
    const auto found = rule_counts().find(rule);
    return found == rule_counts().end() ? 0 : found->second;
}

// Forget every count, for runs whose checkers first saw random state
extern "C" void bn_chk_clear() { rule_counts().clear(); }
