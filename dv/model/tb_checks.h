// ============================================================================
// tb_checks.h : register and QoS test commands
// ============================================================================

#pragma once

#include <string>

namespace tb {

class TestCase;
struct Command;

// Register map, error capture and interrupt
bool reg_verb(const std::string& verb);
void reg_run(TestCase& test, const Command& command);

// Injection regulators and priority
bool qos_verb(const std::string& verb);
void qos_run(TestCase& test, const Command& command);
void qos_final();
void qos_tile_reset(int tile);

}  // namespace tb
