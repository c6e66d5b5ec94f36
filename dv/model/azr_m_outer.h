// ============================================================================
// azr_m_outer.h : soft-aided outer decoder and Berlekamp-Massey path
// ============================================================================

#ifndef AZR_M_OUTER_H
#define AZR_M_OUTER_H

#include <vector>

namespace azr {

constexpr int kListSize      = 16;
constexpr int kNoPos         = -1;
constexpr int kPairTrial     = -1;   // source of the pair, empty and single candidates
constexpr int kSupportLimit  = 24;   // unsatisfied checks up to which support admits a trial
constexpr int kSupportChecks = 3;    // checks in U that support a position
constexpr int kExplainPasses = 3;    // passes of the explanation over the parity block columns

// Parity block columns in the explanation's order, no two consecutive ones
// (the last and the first included) in a common block row
constexpr int kExplainOrder[16] = {129, 136, 142, 130, 137, 133, 140, 143, 131, 139, 135, 144, 132, 141, 134, 138};

// ============================================================================
// GF(2^16) beyond gf_mul
// ============================================================================

int gf_log(int x);      // -1 for zero
int gf_inv(int x);      // 0 for zero
int gf_cube(int x);
int gf_trace(int x);

// Position of a nonzero element, kNoPos when log(x) exceeds 33,023
int outer_position(int x);

// Roots of the closed form for one or two errors with these syndromes:
// 1 root when s3 = s1^3, 2 roots when the trace test passes, else 0.
// Roots may be zero or lie out of range, the caller drops them.
int outer_solve(int s1, int s3, int roots[2]);

// ============================================================================
// Decoder
// ============================================================================

struct OuterCandidate {
  int  count          = 0;        // positions, 0 to 3
  int  pos[3]         = {kNoPos, kNoPos, kNoPos};
  int  score          = 0;
  int  trial          = kPairTrial;   // list index of the trial, or kPairTrial
  int  unsatisfied    = 0;        // LDPC checks left in the corrected word
  bool syndromes_zero = false;    // s1 and s3 of the corrected word are zero
  bool supported      = false;    // every position has kSupportChecks checks in U
  bool explained      = false;    // closed form whose left checks the explanation empties
  bool checked        = false;    // syndromes zero, and within the limit, supported within
                                  // kSupportLimit, or an explained closed form
  bool accepted       = false;    // checked, or the closed form when no candidate is checked
};

struct OuterResult {
  int  s1          = 0;
  int  s3          = 0;
  int  unsatisfied = 0;        // checks in U
  int  list[kListSize] = {};   // least reliable information positions
  int  dropped     = 0;        // candidates dropped by the range, repeat and zero rules
  int  bch         = 0;        // 1 syndrome zero, 2 corrected, 3 uncorrectable
  bool standin     = false;    // closed form applied without passing the LDPC test
  bool explained   = false;    // closed form applied ahead of the trials, explained
  int  count       = 0;        // positions applied
  int  pos[3]      = {kNoPos, kNoPos, kNoPos};   // ascending
  std::vector<OuterCandidate> ranked;             // surviving candidates in rank order
};

// Decodes an unconverged sector from its kN reported LLRs. A closed form
// whose left checks the explanation empties is applied ahead of every
// trial. Otherwise the first ranked candidate that zeroes both syndromes and
// either leaves at most check_limit unsatisfied checks, or has all its
// positions supported and leaves at most kSupportLimit, is applied. When
// there is none, the closed form is applied.
void outer_decode(const int *llr, int bias, int check_limit, OuterResult &out);

// Whether the explanation of Section 5.7 empties a set of checks: passes
// over the parity block columns that flip every parity position with two or
// more of its four checks in the set
bool parity_explained(const std::vector<int> &set);

// Unsatisfied LDPC checks of a kN-bit word, ascending check indices
void ldpc_unsatisfied_set(const int *hd, std::vector<int> &checks);

// Checks of position v, counted once per position
void ldpc_position_checks(int v, int checks[4]);

// Parity positions on an LDPC check, ascending
const std::vector<int> &ldpc_parity_on_check(int check);

// ============================================================================
// Berlekamp-Massey path
// ============================================================================

constexpr int kBmMaxDegree = 4;

// Error locator sum of sigma[i] z^i (sigma[0] = 1) from S1 to S4, returns
// its length L
int bm_locator(const int syndromes[4], int sigma[kBmMaxDegree + 1]);

// Exponents e of the error locations alpha^e, found as the reciprocal roots
// of the locator by a search over the whole field. Returns the root count.
int bm_roots(const int sigma[kBmMaxDegree + 1], int degree, int exponents[kBmMaxDegree]);

// Decodes s1 and s3 of a binary word, positions ascending, kNoPos for an
// out-of-range root. Returns the locator degree, or -1 when the locator's
// root count differs from its degree.
int bm_decode(int s1, int s3, int pos[2]);

}  // namespace azr

#endif
