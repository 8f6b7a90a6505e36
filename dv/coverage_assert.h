// ============================================================================
// coverage_assert.h : inline assertion-control queries for coverage models
// ============================================================================
#ifndef VMD_COVERAGE_ASSERT_H
#define VMD_COVERAGE_ASSERT_H

#include "verilated.h"

// The model asks the runtime before every assertion check whether that check
// and its pass or fail action are enabled, by a call that the runtime compiles
// out of line. The coverage build rewrites each of these calls, whose
// arguments are constants, to the template below. It reads the same state of
// the context, so $assertcontrol and +verilator+noassert act as before.
class VmdAssertControl final : public VerilatedContext {
public:
    template <VerilatedAssertCtlQuery query, VerilatedAssertType_t type,
              VerilatedAssertDirectiveType_t directive>
    static VL_ATTR_ALWINLINE uint32_t get(const VerilatedContext* context) {
        constexpr uint32_t mask = maskOf(type, directive);
        if constexpr (mask == 0) {
            return 0;
        } else {
            const Serialized& state = context->*(&VmdAssertControl::m_s);
            if constexpr (query == VerilatedAssertCtlQuery::ASSERT_CTL_ON) {
                return (state.m_assertOn & mask) != 0;
            } else if constexpr (query == VerilatedAssertCtlQuery::ASSERT_CTL_KILL) {
                static_assert((mask & (mask - 1)) == 0, "kill query of several slots");
                return state.m_assertKill[slotOf(mask)];
            } else if constexpr (query == VerilatedAssertCtlQuery::ASSERT_CTL_PASS_ON_VACUOUS) {
                return (state.m_assertPassOnVacuous & mask) != 0;
            } else if constexpr (query
                                 == VerilatedAssertCtlQuery::ASSERT_CTL_PASS_ON_NONVACUOUS) {
                return (state.m_assertPassOnNonvacuous & mask) != 0;
            } else {
                static_assert(query == VerilatedAssertCtlQuery::ASSERT_CTL_FAIL_ON,
                              "unknown assertion-control query");
                return (state.m_assertFailOn & mask) != 0;
            }
        }
    }

private:
    // Three directive bits for each assertion type, as the runtime lays out
    // its masks
    static constexpr int directiveWidth = 3;

    static constexpr uint32_t maskOf(VerilatedAssertType_t type,
                                     VerilatedAssertDirectiveType_t directive) {
        uint32_t mask = 0;
        for (int i = 0; i < std::numeric_limits<VerilatedAssertType_t>::digits; ++i) {
            if ((type >> i) & 1) mask |= static_cast<uint32_t>(directive) << (i * directiveWidth);
        }
        return mask;
    }

    static constexpr int slotOf(uint32_t mask) {
        int slot = 0;
        while (mask > 1) {
            mask >>= 1;
            ++slot;
        }
        return slot;
    }
};

#endif
