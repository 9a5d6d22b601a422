// ============================================================================
// hx_assert_ctl.h : inline assertion-control queries for Verilator models
// ============================================================================
#ifndef HX_ASSERT_CTL_H
#define HX_ASSERT_CTL_H

#include "verilated.h"

// The state layout below is that of verilated.cpp in this release. Check
// VerilatedContext::assertCtlGet and assertOnMask before changing the number.
#if VERILATOR_VERSION_INTEGER != 5052000
#error "hx_assert_ctl.h follows Verilator 5.052; compare it with the new verilated.cpp"
#endif

// Answers exactly as VerilatedContext::assertCtlGet and reads the same live
// state, so $assertoff, $assertkill and +verilator+noassert still act. The
// stock call is out of line and rebuilds its mask in a loop on every
// evaluation of every assertion; here the mask is a constant of the call site.
class HxAssertCtl final : VerilatedContext {
    static constexpr int DIRECTIVE_BITS = 3;
    static constexpr int TYPE_BITS = 8;

    static constexpr uint32_t mask(VerilatedAssertType_t types, VerilatedAssertDirectiveType_t directives) {
        uint32_t result = 0;
        for (int bit = 0; bit < TYPE_BITS; ++bit) {
            if ((types >> bit) & 1U) result |= static_cast<uint32_t>(directives) << (bit * DIRECTIVE_BITS);
        }
        return result;
    }

    static constexpr int slot(uint32_t value) {
        int result = 0;
        while (value > 1U) {
            value >>= 1;
            ++result;
        }
        return result;
    }

public:
    HxAssertCtl() = delete;

    template <VerilatedAssertCtlQuery Query, VerilatedAssertType_t Type, VerilatedAssertDirectiveType_t Directive>
    static inline uint32_t get(const VerilatedContext* contextp) {
        constexpr uint32_t bits = mask(Type, Directive);
        static_assert(Query != VerilatedAssertCtlQuery::ASSERT_CTL_KILL || (bits & (bits - 1U)) == 0U,
                      "a kill query names one assertion and directive type");
        if (!bits) return 0;
        const auto& state = contextp->*(&HxAssertCtl::m_s);
        switch (Query) {
            case VerilatedAssertCtlQuery::ASSERT_CTL_ON: return (state.m_assertOn & bits) != 0;
            case VerilatedAssertCtlQuery::ASSERT_CTL_KILL: return state.m_assertKill[slot(bits)];
            case VerilatedAssertCtlQuery::ASSERT_CTL_PASS_ON_VACUOUS: return (state.m_assertPassOnVacuous & bits) != 0;
            case VerilatedAssertCtlQuery::ASSERT_CTL_PASS_ON_NONVACUOUS:
                return (state.m_assertPassOnNonvacuous & bits) != 0;
            case VerilatedAssertCtlQuery::ASSERT_CTL_FAIL_ON: return (state.m_assertFailOn & bits) != 0;
        }
        return contextp->assertCtlGet(Query, Type, Directive);
    }
};

#endif
