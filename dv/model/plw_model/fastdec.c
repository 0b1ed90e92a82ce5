/* Fast list decoders for statistics runs */

#include <math.h>
#include <stdint.h>
#include <string.h>

#define MAX_N 512
#define MAX_LEVELS 10
#define MAX_L 8
#define MAX_K 164
#define CRC_LENGTH 24
#define PM_MAX 4095
#define LLR_MAX 127
#define MAX_RNTIS 8

enum { RATE0, RATE1, REPETITION, SPC, SPLIT };

enum { OUT_HIT = 0, OUT_CRC_FAIL = 1, OUT_EARLY_STOP = 2 };

/* Trial parameters shared by every decode of a batch */
typedef struct {
    int n;
    int k;
    int list_size;
    int early_stop;
    const uint8_t *frozen;
    const int32_t *is_crc;
    const int32_t *value;
    int32_t start;
    const uint8_t *check;
    const int32_t *expect;
    int rnti_count;
    const int32_t *rnti_index;
    const int32_t *rnti_value;
    int32_t final_mask;
} code_t;

/* Fixed-point list state; LLR, left and returned partial sums live in per-path banks */
typedef struct {
    const code_t *code;
    int active;
    int stopped;
    int bit_count;
    int selections;
    int32_t pm[MAX_L];
    int32_t syndrome[MAX_L];
    uint8_t fail[MAX_L];
    uint8_t bits[MAX_L][MAX_K];
    int16_t alpha[MAX_L + 1][MAX_LEVELS][MAX_N];
    uint8_t left[MAX_L][MAX_LEVELS][MAX_N];
    uint8_t ret[MAX_L][MAX_LEVELS][MAX_N];
    uint8_t alpha_ptr[MAX_L][MAX_LEVELS];
    uint8_t left_ptr[MAX_L][MAX_LEVELS];
    uint8_t ret_ptr[MAX_L][MAX_LEVELS];
} state_t;

static int classify(const uint8_t *frozen, int size)
{
    int count = 0;
    for (int i = 0; i < size; i++)
        count += frozen[i] != 0;
    if (count == size)
        return RATE0;
    if (count == 0 && size <= 16)
        return RATE1;
    if (size >= 2 && size <= 32 && count == size - 1 && !frozen[size - 1])
        return REPETITION;
    if (size >= 4 && size <= 16 && count == 1 && frozen[0])
        return SPC;
    return SPLIT;
}

static int32_t clip_pm(int32_t value)
{
    return value < 0 ? 0 : (value > PM_MAX ? PM_MAX : value);
}

static int clip_llr(int value)
{
    return value < -LLR_MAX ? -LLR_MAX : (value > LLR_MAX ? LLR_MAX : value);
}

/* Keep the best min(L, 2P) of candidates 2p + b, ties to the lower index */
static void select_paths(state_t *s, const int32_t *metrics, int *parent, int *choice)
{
    int count = 2 * s->active;
    int order[2 * MAX_L];
    for (int i = 0; i < count; i++) {
        int j = i;
        while (j > 0 && metrics[order[j - 1]] > metrics[i]) {
            order[j] = order[j - 1];
            j--;
        }
        order[j] = i;
    }
    int keep = count < s->code->list_size ? count : s->code->list_size;

    /* Copy the surviving path state */
    int32_t syndrome[MAX_L];
    uint8_t fail[MAX_L];
    uint8_t alpha_ptr[MAX_L][MAX_LEVELS];
    uint8_t left_ptr[MAX_L][MAX_LEVELS];
    uint8_t ret_ptr[MAX_L][MAX_LEVELS];
    uint8_t bits[MAX_L][MAX_K];
    for (int i = 0; i < keep; i++) {
        int p = order[i] >> 1;
        parent[i] = p;
        choice[i] = order[i] & 1;
        syndrome[i] = s->syndrome[p];
        fail[i] = s->fail[p];
        memcpy(alpha_ptr[i], s->alpha_ptr[p], MAX_LEVELS);
        memcpy(left_ptr[i], s->left_ptr[p], MAX_LEVELS);
        memcpy(ret_ptr[i], s->ret_ptr[p], MAX_LEVELS);
        memcpy(bits[i], s->bits[p], (size_t)s->bit_count);
    }
    for (int i = 0; i < keep; i++) {
        s->pm[i] = metrics[order[i]];
        s->syndrome[i] = syndrome[i];
        s->fail[i] = fail[i];
        memcpy(s->alpha_ptr[i], alpha_ptr[i], MAX_LEVELS);
        memcpy(s->left_ptr[i], left_ptr[i], MAX_LEVELS);
        memcpy(s->ret_ptr[i], ret_ptr[i], MAX_LEVELS);
        memcpy(s->bits[i], bits[i], (size_t)s->bit_count);
    }
    s->active = keep;
    s->selections++;
}

/* Apply decoded bits u[p][0..count) in decode order to bits, syndrome and fail flags */
static void apply_bits(state_t *s, uint8_t u[][32], int count)
{
    const code_t *c = s->code;
    for (int column = 0; column < count; column++) {
        int k = s->bit_count;
        int all_fail = 1;
        for (int p = 0; p < s->active; p++) {
            int bit = u[p][column];
            s->bits[p][k] = (uint8_t)bit;
            if (!c->is_crc[k]) {
                if (bit)
                    s->syndrome[p] ^= c->value[k];
            } else {
                int shift = CRC_LENGTH - 1 - c->value[k];
                s->syndrome[p] ^= bit << shift;
                if (c->check[c->value[k]] && ((s->syndrome[p] >> shift) & 1) != c->expect[c->value[k]])
                    s->fail[p] = 1;
            }
            all_fail &= s->fail[p];
        }
        s->bit_count++;
        if (c->early_stop && all_fail) {
            s->stopped = 1;
            return;
        }
    }
}

/* u = beta G over GF(2), in place */
static void transform(uint8_t *x, int size)
{
    for (int half = 1; half < size; half *= 2)
        for (int base = 0; base < size; base += 2 * half)
            for (int i = 0; i < half; i++)
                x[base + i] ^= x[base + half + i];
}

/* Stable ascending order of magnitudes */
static void rank(const int *magnitude, int size, uint8_t *order)
{
    for (int i = 0; i < size; i++) {
        int j = i;
        while (j > 0 && magnitude[order[j - 1]] > magnitude[i]) {
            order[j] = order[j - 1];
            j--;
        }
        order[j] = (uint8_t)i;
    }
}

static void write_ret(state_t *s, int depth, uint8_t beta[][32], int size)
{
    for (int p = 0; p < s->active; p++) {
        memcpy(s->ret[p][depth], beta[p], (size_t)size);
        s->ret_ptr[p][depth] = (uint8_t)p;
    }
}

static void leaf(state_t *s, int kind, int depth, int size)
{
    int list_size = s->code->list_size;
    uint8_t beta[MAX_L][32];
    uint8_t hard[MAX_L][32];
    uint8_t order[MAX_L][32];
    uint8_t u[MAX_L][32];
    int magnitude[MAX_L][32];
    int32_t metrics[2 * MAX_L];
    int parent[MAX_L];
    int choice[MAX_L];

    /* Rate-0 nodes can span the whole code, so they bypass the node buffers */
    if (kind == RATE0) {
        for (int p = 0; p < s->active; p++) {
            const int16_t *alpha = s->alpha[s->alpha_ptr[p][depth]][depth];
            int32_t sum = 0;
            for (int i = 0; i < size; i++)
                sum += alpha[i] < 0 ? -alpha[i] : 0;
            s->pm[p] = clip_pm(s->pm[p] + sum);
            memset(s->ret[p][depth], 0, (size_t)size);
            s->ret_ptr[p][depth] = (uint8_t)p;
        }
        return;
    }

    for (int p = 0; p < s->active; p++) {
        const int16_t *alpha = s->alpha[s->alpha_ptr[p][depth]][depth];
        for (int i = 0; i < size; i++) {
            magnitude[p][i] = alpha[i] < 0 ? -alpha[i] : alpha[i];
            hard[p][i] = alpha[i] < 0;
        }
    }

    if (kind == REPETITION) {
        int active = s->active;
        for (int p = 0; p < active; p++) {
            int32_t against_zero = 0, against_one = 0;
            const int16_t *alpha = s->alpha[s->alpha_ptr[p][depth]][depth];
            for (int i = 0; i < size; i++) {
                if (alpha[i] < 0)
                    against_zero += -alpha[i];
                else if (alpha[i] > 0)
                    against_one += alpha[i];
            }
            metrics[2 * p] = clip_pm(s->pm[p] + against_zero);
            metrics[2 * p + 1] = clip_pm(s->pm[p] + against_one);
        }
        select_paths(s, metrics, parent, choice);
        for (int p = 0; p < s->active; p++) {
            memset(beta[p], choice[p], (size_t)size);
            u[p][0] = (uint8_t)choice[p];
        }
        apply_bits(s, u, 1);
        write_ret(s, depth, beta, size);
        return;
    }

    for (int p = 0; p < s->active; p++) {
        memcpy(beta[p], hard[p], (size_t)size);
        rank(magnitude[p], size, order[p]);
    }

    if (kind == RATE1) {
        int splits = list_size - 1 < size ? list_size - 1 : size;
        for (int t = 0; t < splits; t++) {
            int active = s->active;
            for (int p = 0; p < active; p++) {
                metrics[2 * p] = s->pm[p];
                metrics[2 * p + 1] = clip_pm(s->pm[p] + magnitude[p][order[p][t]]);
            }
            select_paths(s, metrics, parent, choice);
            uint8_t new_beta[MAX_L][32], new_order[MAX_L][32];
            int new_magnitude[MAX_L][32];
            for (int p = 0; p < s->active; p++) {
                memcpy(new_beta[p], beta[parent[p]], (size_t)size);
                memcpy(new_order[p], order[parent[p]], (size_t)size);
                memcpy(new_magnitude[p], magnitude[parent[p]], sizeof(int) * (size_t)size);
            }
            for (int p = 0; p < s->active; p++) {
                memcpy(beta[p], new_beta[p], (size_t)size);
                memcpy(order[p], new_order[p], (size_t)size);
                memcpy(magnitude[p], new_magnitude[p], sizeof(int) * (size_t)size);
                beta[p][order[p][t]] ^= (uint8_t)choice[p];
            }
        }
        for (int p = 0; p < s->active; p++) {
            memcpy(u[p], beta[p], (size_t)size);
            transform(u[p], size);
        }
        apply_bits(s, u, size);
        write_ret(s, depth, beta, size);
        return;
    }

    /* SPC: even parity first, then splits on the least reliable pairs */
    for (int p = 0; p < s->active; p++) {
        int parity = 0;
        for (int i = 0; i < size; i++)
            parity ^= beta[p][i];
        if (parity) {
            beta[p][order[p][0]] ^= 1;
            s->pm[p] = clip_pm(s->pm[p] + magnitude[p][order[p][0]]);
        }
    }
    int splits = list_size < size ? list_size : size;
    for (int t = 1; t < splits; t++) {
        int active = s->active;
        for (int p = 0; p < active; p++) {
            int first = order[p][0];
            int first_magnitude = magnitude[p][first];
            int agrees = beta[p][first] == hard[p][first];
            metrics[2 * p] = s->pm[p];
            metrics[2 * p + 1] = clip_pm(s->pm[p] + magnitude[p][order[p][t]]
                                         + (agrees ? first_magnitude : -first_magnitude));
        }
        select_paths(s, metrics, parent, choice);
        uint8_t new_beta[MAX_L][32], new_order[MAX_L][32], new_hard[MAX_L][32];
        int new_magnitude[MAX_L][32];
        for (int p = 0; p < s->active; p++) {
            memcpy(new_beta[p], beta[parent[p]], (size_t)size);
            memcpy(new_order[p], order[parent[p]], (size_t)size);
            memcpy(new_hard[p], hard[parent[p]], (size_t)size);
            memcpy(new_magnitude[p], magnitude[parent[p]], sizeof(int) * (size_t)size);
        }
        for (int p = 0; p < s->active; p++) {
            memcpy(beta[p], new_beta[p], (size_t)size);
            memcpy(order[p], new_order[p], (size_t)size);
            memcpy(hard[p], new_hard[p], (size_t)size);
            memcpy(magnitude[p], new_magnitude[p], sizeof(int) * (size_t)size);
            beta[p][order[p][t]] ^= (uint8_t)choice[p];
            beta[p][order[p][0]] ^= (uint8_t)choice[p];
        }
    }
    for (int p = 0; p < s->active; p++) {
        uint8_t x[32];
        memcpy(x, beta[p], (size_t)size);
        transform(x, size);
        memcpy(u[p], x + 1, (size_t)(size - 1));
    }
    apply_bits(s, u, size - 1);
    write_ret(s, depth, beta, size);
}

static void node(state_t *s, int offset, int size, int depth)
{
    int kind = classify(s->code->frozen + offset, size);
    if (kind != SPLIT) {
        leaf(s, kind, depth, size);
        return;
    }
    int half = size / 2;

    /* f step */
    for (int p = 0; p < s->active; p++) {
        const int16_t *alpha = s->alpha[s->alpha_ptr[p][depth]][depth];
        int16_t *child = s->alpha[p][depth + 1];
        for (int i = 0; i < half; i++) {
            int a = alpha[i], b = alpha[i + half];
            int ma = a < 0 ? -a : a, mb = b < 0 ? -b : b;
            int m = ma < mb ? ma : mb;
            child[i] = (int16_t)(((a < 0) != (b < 0)) ? -m : m);
        }
        s->alpha_ptr[p][depth + 1] = (uint8_t)p;
    }
    node(s, offset, half, depth + 1);
    if (s->stopped)
        return;

    /* Keep the left partial sums */
    for (int p = 0; p < s->active; p++) {
        memcpy(s->left[p][depth], s->ret[s->ret_ptr[p][depth + 1]][depth + 1], (size_t)half);
        s->left_ptr[p][depth] = (uint8_t)p;
    }

    /* g step */
    for (int p = 0; p < s->active; p++) {
        const int16_t *alpha = s->alpha[s->alpha_ptr[p][depth]][depth];
        const uint8_t *beta = s->left[s->left_ptr[p][depth]][depth];
        int16_t *child = s->alpha[p][depth + 1];
        for (int i = 0; i < half; i++)
            child[i] = (int16_t)clip_llr(beta[i] ? alpha[i + half] - alpha[i] : alpha[i + half] + alpha[i]);
        s->alpha_ptr[p][depth + 1] = (uint8_t)p;
    }
    node(s, offset + half, half, depth + 1);
    if (s->stopped)
        return;

    /* Combine */
    for (int p = 0; p < s->active; p++) {
        const uint8_t *left = s->left[s->left_ptr[p][depth]][depth];
        const uint8_t *right = s->ret[s->ret_ptr[p][depth + 1]][depth + 1];
        uint8_t *out = s->ret[p][depth];
        for (int i = 0; i < half; i++) {
            out[i] = left[i] ^ right[i];
            out[half + i] = right[i];
        }
        s->ret_ptr[p][depth] = (uint8_t)p;
    }
}

/*
 * Decode count trials of n LLRs each. Per trial: outcome, list index,
 * RNTI entry, metric, selections and K bits in decode order.
 */
int plw_fixed_decode(int count, const int16_t *llrs, int n, const uint8_t *frozen, int k, int list_size,
                     int early_stop, const int32_t *is_crc, const int32_t *value, int32_t start,
                     const uint8_t *check, const int32_t *expect, int rnti_count, const int32_t *rnti_index,
                     const int32_t *rnti_value, int32_t final_mask, int32_t *outcome, int32_t *path,
                     int32_t *rnti, int32_t *metric, int32_t *selections, uint8_t *bits)
{
    static state_t s;
    code_t code = {n, k, list_size, early_stop, frozen, is_crc, value, start, check, expect,
                   rnti_count, rnti_index, rnti_value, final_mask};
    int levels = 0;
    while ((1 << levels) < n)
        levels++;
    if ((1 << levels) != n || n > MAX_N || k > MAX_K || list_size > MAX_L || rnti_count > MAX_RNTIS)
        return -1;

    for (int t = 0; t < count; t++) {
        const int16_t *llr = llrs + (size_t)t * (size_t)n;
        s.code = &code;
        s.active = 1;
        s.stopped = 0;
        s.bit_count = 0;
        s.selections = 0;
        s.pm[0] = 0;
        s.syndrome[0] = start;
        s.fail[0] = 0;
        for (int i = 0; i < n; i++) {
            if (llr[i] < -LLR_MAX || llr[i] > LLR_MAX)
                return -2;
            s.alpha[MAX_L][0][i] = llr[i];
        }
        s.alpha_ptr[0][0] = MAX_L;
        node(&s, 0, n, 0);

        outcome[t] = OUT_CRC_FAIL;
        path[t] = -1;
        rnti[t] = -1;
        metric[t] = -1;
        selections[t] = s.selections;
        memset(bits + (size_t)t * (size_t)k, 0, (size_t)k);
        if (s.stopped) {
            outcome[t] = OUT_EARLY_STOP;
            continue;
        }
        int all_fail = 1;
        for (int p = 0; p < s.active && outcome[t] != OUT_HIT; p++) {
            all_fail &= s.fail[p];
            if (s.fail[p])
                continue;
            for (int r = 0; r < rnti_count; r++) {
                if ((s.syndrome[p] & final_mask) == (rnti_value[r] & final_mask)) {
                    outcome[t] = OUT_HIT;
                    path[t] = p;
                    rnti[t] = rnti_index[r];
                    metric[t] = s.pm[p];
                    memcpy(bits + (size_t)t * (size_t)k, s.bits[p], (size_t)k);
                    break;
                }
            }
        }
        if (outcome[t] != OUT_HIT && all_fail)
            outcome[t] = OUT_EARLY_STOP;
    }
    return 0;
}

/* Floating-point CA-SCL, bit by bit, box-plus f and exact metric increments */
typedef struct {
    int active;
    int bit_count;
    double pm[MAX_L];
    uint8_t bits[MAX_L][MAX_K];
    double alpha[MAX_L + 1][MAX_LEVELS][MAX_N];
    uint8_t left[MAX_L][MAX_LEVELS][MAX_N];
    uint8_t ret[MAX_L][MAX_LEVELS][MAX_N];
    uint8_t alpha_ptr[MAX_L][MAX_LEVELS];
    uint8_t left_ptr[MAX_L][MAX_LEVELS];
    uint8_t ret_ptr[MAX_L][MAX_LEVELS];
    const uint8_t *frozen;
    int list_size;
} float_state_t;

static double log_add_exp0(double x)
{
    return x > 0 ? x + log1p(exp(-x)) : log1p(exp(x));
}

static double box_plus(double a, double b)
{
    const double limit = 1.0 - 1e-15;
    double product = tanh(a / 2.0) * tanh(b / 2.0);
    if (product < -limit)
        product = -limit;
    if (product > limit)
        product = limit;
    return 2.0 * atanh(product);
}

static void float_select(float_state_t *s, const double *metrics, int *choice)
{
    int count = 2 * s->active;
    int order[2 * MAX_L];
    for (int i = 0; i < count; i++) {
        int j = i;
        while (j > 0 && metrics[order[j - 1]] > metrics[i]) {
            order[j] = order[j - 1];
            j--;
        }
        order[j] = i;
    }
    int keep = count < s->list_size ? count : s->list_size;
    uint8_t alpha_ptr[MAX_L][MAX_LEVELS];
    uint8_t left_ptr[MAX_L][MAX_LEVELS];
    uint8_t ret_ptr[MAX_L][MAX_LEVELS];
    uint8_t bits[MAX_L][MAX_K];
    for (int i = 0; i < keep; i++) {
        int p = order[i] >> 1;
        choice[i] = order[i] & 1;
        memcpy(alpha_ptr[i], s->alpha_ptr[p], MAX_LEVELS);
        memcpy(left_ptr[i], s->left_ptr[p], MAX_LEVELS);
        memcpy(ret_ptr[i], s->ret_ptr[p], MAX_LEVELS);
        memcpy(bits[i], s->bits[p], (size_t)s->bit_count);
    }
    for (int i = 0; i < keep; i++) {
        s->pm[i] = metrics[order[i]];
        memcpy(s->alpha_ptr[i], alpha_ptr[i], MAX_LEVELS);
        memcpy(s->left_ptr[i], left_ptr[i], MAX_LEVELS);
        memcpy(s->ret_ptr[i], ret_ptr[i], MAX_LEVELS);
        memcpy(s->bits[i], bits[i], (size_t)s->bit_count);
    }
    s->active = keep;
}

static void float_node(float_state_t *s, int offset, int size, int depth)
{
    if (size == 1) {
        double metrics[2 * MAX_L];
        int choice[MAX_L];
        if (s->frozen[offset]) {
            for (int p = 0; p < s->active; p++) {
                double v = s->alpha[s->alpha_ptr[p][depth]][depth][0];
                s->pm[p] += log_add_exp0(-v);
                s->ret[p][depth][0] = 0;
                s->ret_ptr[p][depth] = (uint8_t)p;
            }
            return;
        }
        for (int p = 0; p < s->active; p++) {
            double v = s->alpha[s->alpha_ptr[p][depth]][depth][0];
            metrics[2 * p] = s->pm[p] + log_add_exp0(-v);
            metrics[2 * p + 1] = s->pm[p] + log_add_exp0(v);
        }
        float_select(s, metrics, choice);
        for (int p = 0; p < s->active; p++) {
            s->bits[p][s->bit_count] = (uint8_t)choice[p];
            s->ret[p][depth][0] = (uint8_t)choice[p];
            s->ret_ptr[p][depth] = (uint8_t)p;
        }
        s->bit_count++;
        return;
    }
    int half = size / 2;

    /* f step */
    for (int p = 0; p < s->active; p++) {
        const double *alpha = s->alpha[s->alpha_ptr[p][depth]][depth];
        double *child = s->alpha[p][depth + 1];
        for (int i = 0; i < half; i++)
            child[i] = box_plus(alpha[i], alpha[i + half]);
        s->alpha_ptr[p][depth + 1] = (uint8_t)p;
    }
    float_node(s, offset, half, depth + 1);

    /* Keep the left partial sums */
    for (int p = 0; p < s->active; p++) {
        memcpy(s->left[p][depth], s->ret[s->ret_ptr[p][depth + 1]][depth + 1], (size_t)half);
        s->left_ptr[p][depth] = (uint8_t)p;
    }

    /* g step */
    for (int p = 0; p < s->active; p++) {
        const double *alpha = s->alpha[s->alpha_ptr[p][depth]][depth];
        const uint8_t *beta = s->left[s->left_ptr[p][depth]][depth];
        double *child = s->alpha[p][depth + 1];
        for (int i = 0; i < half; i++)
            child[i] = beta[i] ? alpha[i + half] - alpha[i] : alpha[i + half] + alpha[i];
        s->alpha_ptr[p][depth + 1] = (uint8_t)p;
    }
    float_node(s, offset + half, half, depth + 1);

    /* Combine */
    for (int p = 0; p < s->active; p++) {
        const uint8_t *left = s->left[s->left_ptr[p][depth]][depth];
        const uint8_t *right = s->ret[s->ret_ptr[p][depth + 1]][depth + 1];
        uint8_t *out = s->ret[p][depth];
        for (int i = 0; i < half; i++) {
            out[i] = left[i] ^ right[i];
            out[half + i] = right[i];
        }
        s->ret_ptr[p][depth] = (uint8_t)p;
    }
}

/*
 * Floating-point decode of count trials. The CRC is checked only on the
 * final list, in list order. Per trial: outcome (hit or CRC failure), list
 * index, RNTI entry, metric and the K bits of the winner or of list index 0.
 */
int plw_float_decode(int count, const double *llrs, int n, const uint8_t *frozen, int k, int list_size,
                     const int32_t *is_crc, const int32_t *value, int32_t start, int rnti_count,
                     const int32_t *rnti_index, const int32_t *rnti_value, int32_t *outcome, int32_t *path,
                     int32_t *rnti, double *metric, uint8_t *bits)
{
    static float_state_t s;
    if (n > MAX_N || k > MAX_K || list_size > MAX_L || rnti_count > MAX_RNTIS)
        return -1;
    s.frozen = frozen;
    s.list_size = list_size;

    for (int t = 0; t < count; t++) {
        const double *llr = llrs + (size_t)t * (size_t)n;
        s.active = 1;
        s.bit_count = 0;
        s.pm[0] = 0.0;
        memcpy(s.alpha[MAX_L][0], llr, sizeof(double) * (size_t)n);
        s.alpha_ptr[0][0] = MAX_L;
        float_node(&s, 0, n, 0);

        outcome[t] = OUT_CRC_FAIL;
        path[t] = -1;
        rnti[t] = -1;
        metric[t] = s.pm[0];
        memcpy(bits + (size_t)t * (size_t)k, s.bits[0], (size_t)k);
        for (int p = 0; p < s.active && outcome[t] != OUT_HIT; p++) {
            int32_t syndrome = start;
            for (int j = 0; j < k; j++) {
                if (!s.bits[p][j])
                    continue;
                syndrome ^= is_crc[j] ? 1 << (CRC_LENGTH - 1 - value[j]) : value[j];
            }
            for (int r = 0; r < rnti_count; r++) {
                if (syndrome == rnti_value[r]) {
                    outcome[t] = OUT_HIT;
                    path[t] = p;
                    rnti[t] = rnti_index[r];
                    metric[t] = s.pm[p];
                    memcpy(bits + (size_t)t * (size_t)k, s.bits[p], (size_t)k);
                    break;
                }
            }
        }
    }
    return 0;
}
