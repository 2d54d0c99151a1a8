/* Test frame builder */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NMAX_FULL    16384
#define NMAX_REDUCED 2048
#define NENT_MAX     256
#define WORDS_MAX    (1 + 16 * 64 * 8)
#define RAILS_GAIN   4.0
#define EXTRA_TAPS   4
#define OLDER_MAX    (3 + EXTRA_TAPS)
#define PILOT_PREFIX 8
#define PILOT_PERIOD 16
#define PILOT_SEQ    0x78CCB400u
#define PI           3.14159265358979323846

/* 8PSK symbol k of label b0 + 2 b1 + 4 b2 */
static const int psk8_symbol[8] = {0, 3, 7, 4, 1, 2, 6, 5};

typedef struct {
    uint32_t hdr;
    int zdiv, nb, mb, ilv, scale, nent;
    int z, n, k;
    uint16_t ent[NENT_MAX];
} code_t;

typedef struct {
    int hi[4];
    int hq[4];
    int xi[EXTRA_TAPS];
    int xq[EXTRA_TAPS];
} taps_t;

static void die(const char *msg, const char *arg)
{
    fprintf(stderr, "srg_frames: %s%s%s\n", msg, arg ? " " : "", arg ? arg : "");
    exit(2);
}

/* Draw random numbers with xoshiro256**, seeded through splitmix64 */
typedef struct {
    uint64_t s[4];
} rng_t;

static uint64_t splitmix64(uint64_t *x)
{
    uint64_t z = (*x += 0x9E3779B97F4A7C15ULL);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
}

/*
 * Seed the frame's stream, then from the next four splitmix64 outputs the
 * older symbols' stream, and from the four after those the preamble's noise
 */
static void rng_seed(rng_t *r, rng_t *older, rng_t *pilot, uint64_t seed, uint64_t frame)
{
    uint64_t x = seed * 0x100000001B3ULL + frame;
    for (int i = 0; i < 4; i++)
        r->s[i] = splitmix64(&x);
    for (int i = 0; i < 4; i++)
        older->s[i] = splitmix64(&x);
    for (int i = 0; i < 4; i++)
        pilot->s[i] = splitmix64(&x);
}

static uint64_t rotl(uint64_t v, int k)
{
    return (v << k) | (v >> (64 - k));
}

static uint64_t rng_next(rng_t *r)
{
    uint64_t *s = r->s;
    uint64_t result = rotl(s[1] * 5, 7) * 9;
    uint64_t t = s[1] << 17;
    s[2] ^= s[0];
    s[3] ^= s[1];
    s[1] ^= s[2];
    s[0] ^= s[3];
    s[2] ^= t;
    s[3] = rotl(s[3], 45);
    return result;
}

static int rng_bit(rng_t *r)
{
    return (int)(rng_next(r) >> 63);
}

static double rng_uniform(rng_t *r)
{
    return (double)(rng_next(r) >> 11) * (1.0 / 9007199254740992.0);
}

/* Draw a standard normal sample (Marsaglia polar method) */
static double rng_gauss(rng_t *r)
{
    double u, v, s;
    do {
        u = 2.0 * rng_uniform(r) - 1.0;
        v = 2.0 * rng_uniform(r) - 1.0;
        s = u * u + v * v;
    } while (s >= 1.0 || s == 0.0);
    return u * sqrt(-2.0 * log(s) / s);
}

/* Read the hex words of a file, skipping comment and blank lines */
static int read_words(const char *path, uint32_t *words, int max)
{
    FILE *f = fopen(path, "r");
    char line[4096];
    int count = 0;
    if (!f)
        die("cannot open", path);
    while (fgets(line, sizeof line, f)) {
        char *p = line;
        char *end;
        while (*p == ' ' || *p == '\t')
            p++;
        if (*p == '\n' || *p == '\r' || *p == 0)
            continue;
        if (p[0] == '/' && p[1] == '/')
            continue;
        if (count >= max)
            die("too many words in", path);
        words[count++] = (uint32_t)strtoul(p, &end, 16);
        if (end == p)
            die("unparsed line in", path);
        while (*end == ' ' || *end == '\t' || *end == '\r' || *end == '\n')
            end++;
        if (*end)
            die("unparsed line in", path);
    }
    fclose(f);
    return count;
}

static void load_code(const char *path, code_t *c)
{
    static uint32_t words[1 + 1024];
    int count = read_words(path, words, 1 + 1024);
    if (count < 1)
        die("no header in", path);
    c->hdr = words[0];
    c->zdiv = c->hdr & 0xF;
    c->nb = (c->hdr >> 4) & 0x7F;
    c->mb = (c->hdr >> 11) & 0x1F;
    c->ilv = (c->hdr >> 16) & 0x3;
    c->scale = (c->hdr >> 18) & 0x1F;
    c->nent = (c->hdr >> 23) & 0x1FF;
    c->z = 32 * c->zdiv;
    c->n = c->nb * c->z;
    c->k = (c->nb - c->mb) * c->z;
    if (count - 1 != (c->nent < NENT_MAX ? c->nent : NENT_MAX))
        die("entry count differs from NENT in", path);
    memset(c->ent, 0, sizeof c->ent);
    for (int e = 0; e < count - 1; e++)
        c->ent[e] = (uint16_t)(words[1 + e] & 0x7FFF);
}

/* Check a profile (doc/interface.rst, Profile validity) */
static uint32_t check_code(const code_t *c, int nmax)
{
    uint32_t err = 0;
    int n = c->nent < NENT_MAX ? c->nent : NENT_MAX;
    int layers = 0, run = 0;
    uint64_t in_layer = 0, used = 0;

    if (c->zdiv == 0 || c->zdiv > 8)
        err |= 1u << 0;
    if (c->nb < 2 || c->nb > 64)
        err |= 1u << 1;
    if (c->mb == 0 || c->mb > 16 || c->mb >= c->nb)
        err |= 1u << 2;
    if (c->nb * c->zdiv * 32 > nmax)
        err |= 1u << 3;
    if (c->nent == 0 || c->nent > NENT_MAX)
        err |= 1u << 4;
    if (c->ilv == 3 || c->nb % (1 << c->ilv) != 0)
        err |= 1u << 5;
    if (c->scale == 0 || c->scale > 16)
        err |= 1u << 6;
    for (int e = 0; e < n; e++) {
        int col = c->ent[e] & 0x3F;
        int shift = (c->ent[e] >> 6) & 0xFF;
        int last = (c->ent[e] >> 14) & 1;
        if (col >= c->nb)
            err |= 1u << 7;
        if (shift >= 32 * c->zdiv)
            err |= 1u << 8;
        if (in_layer >> col & 1)
            err |= 1u << 11;
        in_layer |= 1ULL << col;
        used |= 1ULL << col;
        run++;
        if (run > 32)
            err |= 1u << 9;
        if (last) {
            layers++;
            run = 0;
            in_layer = 0;
        }
    }
    if (layers != c->mb || n == 0 || !((c->ent[n - 1] >> 14) & 1))
        err |= 1u << 10;
    for (int col = 0; col < c->nb; col++)
        if (col > 63 || !(used >> col & 1))
            err |= 1u << 12;
    return err;
}

/* Read the tap words and the optional extra tap words (zero when absent) */
static void load_isi(const char *path, taps_t *t)
{
    uint32_t words[4] = {0, 0, 0, 0};
    int count = read_words(path, words, 4);
    if (count != 2 && count != 4)
        die("expected two or four tap words in", path);
    for (int k = 0; k < 4; k++) {
        uint32_t half = (k < 2 ? words[0] : words[1]) >> (16 * (k & 1));
        uint32_t extra = (k < 2 ? words[2] : words[3]) >> (16 * (k & 1));
        t->hi[k] = (int8_t)(half & 0xFF);
        t->hq[k] = (int8_t)((half >> 8) & 0xFF);
        t->xi[k] = (int8_t)(extra & 0xFF);
        t->xq[k] = (int8_t)((extra >> 8) & 0xFF);
    }
}

/* Encode with the stored circulant rows */
static void encode(const code_t *c, const uint8_t *rows, const uint8_t *info, uint8_t *cw)
{
    int z = c->z, kb = c->nb - c->mb;
    memcpy(cw, info, (size_t)c->k);
    for (int i = 0; i < c->mb; i++) {
        for (int a = 0; a < z; a++) {
            int bit = 0;
            for (int j = 0; j < kb; j++) {
                const uint8_t *row = rows + ((size_t)i * kb + j) * z;
                const uint8_t *u = info + (size_t)j * z;
                for (int b = 0; b < z; b++)
                    bit ^= row[(b - a + z) % z] & u[b];
            }
            cw[c->k + i * z + a] = (uint8_t)bit;
        }
    }
}

/* Count the checks of the profile that a codeword fails */
static int parity_failures(const code_t *c, const uint8_t *cw)
{
    int fails = 0, start = 0;
    for (int e = 0; e < c->nent; e++) {
        if (!((c->ent[e] >> 14) & 1))
            continue;
        for (int t = 0; t < c->z; t++) {
            int x = 0;
            for (int f = start; f <= e; f++) {
                int col = c->ent[f] & 0x3F;
                int shift = (c->ent[f] >> 6) & 0xFF;
                x ^= cw[col * c->z + (t + shift) % c->z];
            }
            fails += x;
        }
        start = e + 1;
    }
    return fails;
}

static int sat8(double v)
{
    double r = floor(v + 0.5);
    if (r > 127.0)
        return 127;
    if (r < -128.0)
        return -128;
    return (int)r;
}

/*
 * Pass symbols xi[0] to xi[L+4] through the taps, add noise from the given
 * stream unless it is NULL, write the sample and shift the history
 */
static void send(FILE *f, const taps_t *t, int mem, double *xi, double *xq, double deviation,
                 double gain, rng_t *noise)
{
    double si = 0.0, sq = 0.0;
    for (int k = 0; k <= mem; k++) {
        si += t->hi[k] * xi[k] - t->hq[k] * xq[k];
        sq += t->hi[k] * xq[k] + t->hq[k] * xi[k];
    }
    for (int j = 0; j < EXTRA_TAPS; j++) {
        int k = mem + 1 + j;
        si += t->xi[j] * xi[k] - t->xq[j] * xq[k];
        sq += t->xi[j] * xq[k] + t->xq[j] * xi[k];
    }
    double yi = si / 2.0, yq = sq / 2.0;
    if (noise) {
        yi += deviation * rng_gauss(noise);
        yq += deviation * rng_gauss(noise);
    }
    int qi = sat8(gain * yi), qq = sat8(gain * yq);
    fprintf(f, "%04x\n", ((qq & 0xFF) << 8) | (qi & 0xFF));
    for (int k = OLDER_MAX; k > 0; k--) {
        xi[k] = xi[k - 1];
        xq[k] = xq[k - 1];
    }
}

/* Place 8PSK point k at angle pi/8 + k pi/4 with |x|^2 = 2 */
static void psk8_point(int k, double *xi, double *xq)
{
    double angle = PI / 8.0 + k * PI / 4.0;
    *xi = sqrt(2.0) * cos(angle);
    *xq = sqrt(2.0) * sin(angle);
}

/* Draw a random 8PSK point from three bits of a stream */
static void psk8_random(rng_t *r, double *xi, double *xq)
{
    int label = rng_bit(r);
    label |= rng_bit(r) << 1;
    label |= rng_bit(r) << 2;
    psk8_point(psk8_symbol[label], xi, xq);
}

static void usage(void)
{
    fprintf(stderr,
            "usage: srg_frames --code F.code --gen F.gen --isi F.isi --ebn0 DB --seed N\n"
            "                  --frames M --out PREFIX [--mem 2|3] [--rails] [--clean]\n"
            "                  [--preamble 1|2|4|8] [--seq HEX] [--8psk]\n"
            "       srg_frames --check F.code [--mem 2|3]\n");
    exit(2);
}

int main(int argc, char **argv)
{
    const char *code_path = NULL, *gen_path = NULL, *isi_path = NULL, *out = NULL;
    const char *check_path = NULL;
    double ebn0 = 0.0;
    int have_ebn0 = 0, mem = 3, rails = 0, clean = 0, frames = 1, periods = 0, psk8 = 0;
    uint32_t seq = PILOT_SEQ;
    unsigned long long seed = 1;

    for (int i = 1; i < argc; i++) {
        const char *a = argv[i];
        const char *v = i + 1 < argc ? argv[i + 1] : NULL;
        if (!strcmp(a, "--rails")) {
            rails = 1;
            continue;
        }
        if (!strcmp(a, "--clean")) {
            clean = 1;
            continue;
        }
        if (!strcmp(a, "--8psk")) {
            psk8 = 1;
            continue;
        }
        if (!v)
            usage();
        i++;
        if (!strcmp(a, "--code"))
            code_path = v;
        else if (!strcmp(a, "--gen"))
            gen_path = v;
        else if (!strcmp(a, "--isi"))
            isi_path = v;
        else if (!strcmp(a, "--out"))
            out = v;
        else if (!strcmp(a, "--check"))
            check_path = v;
        else if (!strcmp(a, "--ebn0")) {
            ebn0 = atof(v);
            have_ebn0 = 1;
        } else if (!strcmp(a, "--seed"))
            seed = strtoull(v, NULL, 0);
        else if (!strcmp(a, "--frames"))
            frames = atoi(v);
        else if (!strcmp(a, "--mem"))
            mem = atoi(v);
        else if (!strcmp(a, "--preamble"))
            periods = atoi(v);
        else if (!strcmp(a, "--seq")) {
            char *end;
            unsigned long long word = strtoull(v, &end, 16);
            if (end == v || *end || word > 0xFFFFFFFFULL)
                die("bad pilot sequence", v);
            seq = (uint32_t)word;
        } else
            usage();
    }
    if (mem != 2 && mem != 3)
        usage();
    if (periods != 0 && periods != 1 && periods != 2 && periods != 4 && periods != 8)
        usage();
    int pilots = periods ? PILOT_PREFIX + PILOT_PERIOD * periods : 0;
    int nmax = mem == 3 ? NMAX_FULL : NMAX_REDUCED;

    /* Print the CHECK_ERR mask in check mode */
    if (check_path) {
        static code_t c;
        load_code(check_path, &c);
        printf("%04x\n", check_code(&c, nmax));
        return 0;
    }
    if (!code_path || !gen_path || !isi_path || !out || !have_ebn0 || frames < 1)
        usage();

    static code_t c;
    load_code(code_path, &c);
    uint32_t err = check_code(&c, nmax);
    if (err) {
        fprintf(stderr, "srg_frames: %s fails profile checks 0x%04x for memory %d\n",
                code_path, err, mem);
        return 2;
    }

    /* Load the generator rows */
    static uint32_t gen[WORDS_MAX];
    int kb = c.nb - c.mb;
    int per = c.z / 32;
    int count = read_words(gen_path, gen, WORDS_MAX);
    if (count != 1 + c.mb * kb * per || gen[0] != c.hdr)
        die("generator does not belong to the code:", gen_path);
    uint8_t *rows = malloc((size_t)c.mb * kb * c.z);
    for (int i = 0; i < c.mb * kb; i++)
        for (int b = 0; b < c.z; b++)
            rows[(size_t)i * c.z + b] = (gen[1 + i * per + b / 32] >> (b % 32)) & 1;

    taps_t t;
    load_isi(isi_path, &t);

    /*
     * Count Eb/N0 at the taps. A QPSK symbol has |x|^2 = 2 and reaches the
     * samples as y = (1/2) sum_k h_k x_{n-k}, so it brings
     * Es = (1/2) sum_k |h_k|^2 squared sample steps. With rate R = K/N and two
     * coded bits a symbol, Eb = Es / (2 R) and N0 = 2 var, where var is the
     * noise variance of one sample component: var = sum_k |h_k|^2 / (8 R Eb/N0).
     * The sum runs over every tap of the channel, the extra taps L+1 to L+4
     * included, because their energy reaches the receiver too. An 8PSK symbol
     * has the same energy and carries three coded bits, so Eb = Es / (3 R)
     * and var = sum_k |h_k|^2 / (12 R Eb/N0).
     */
    double gain = rails ? RAILS_GAIN : 1.0;
    double energy = 0.0;
    for (int k = 0; k <= mem; k++)
        energy += (double)t.hi[k] * t.hi[k] + (double)t.hq[k] * t.hq[k];
    for (int j = 0; j < EXTRA_TAPS; j++)
        energy += (double)t.xi[j] * t.xi[j] + (double)t.xq[j] * t.xq[j];
    double rate = (double)c.k / c.n;
    double var = energy / ((psk8 ? 12.0 : 8.0) * rate * pow(10.0, ebn0 / 10.0));
    double var_rx = var * gain * gain;
    double ideal = var_rx > 0.0 ? 2048.0 / var_rx : 255.0;
    int sigma = ideal > 255.0 ? 255 : ideal < 1.0 ? 1 : (int)floor(ideal + 0.5);

    /* Write the recommended noise scale */
    char path[4096];
    snprintf(path, sizeof path, "%s.sigma", out);
    FILE *f = fopen(path, "w");
    if (!f)
        die("cannot write", path);
    fprintf(f, "// Eb/N0 %.2f dB, variance %.4f squared sample steps%s%s\n", ebn0, var_rx,
            clean ? ", no noise added" : "", rails ? ", rails gain 4" : "");
    if (pilots)
        fprintf(f, "// preamble of %d samples, %d periods of pilot sequence %08x\n", pilots,
                periods, seq);
    fprintf(f, "%02x\n", sigma);
    fclose(f);

    int n = c.n, s = psk8 ? (n + 2) / 3 : n / 2, m = 1 << c.ilv;
    int cols = m * c.z / 32, rowsz = n / cols;
    uint8_t *info = malloc((size_t)c.k);
    uint8_t *cw = malloc((size_t)n);
    uint8_t *tx = calloc((size_t)n + 2, 1);
    double xi[OLDER_MAX + 1], xq[OLDER_MAX + 1];
    printf("srg_frames: %s N %d K %d, Eb/N0 %.2f dB, var %.3f, sigma %d, %d frame(s)\n",
           code_path, n, c.k, ebn0, var_rx, sigma, frames);
    if (pilots)
        printf("srg_frames: preamble of %d samples, sequence %08x\n", pilots, seq);
    if (psk8)
        printf("srg_frames: 8PSK, %d symbols a frame\n", s);

    for (int fr = 0; fr < frames; fr++) {
        rng_t r;
        rng_t older;
        rng_t pilot;
        rng_seed(&r, &older, &pilot, seed, (uint64_t)fr);

        /* Encode random information bits */
        for (int i = 0; i < c.k; i++)
            info[i] = (uint8_t)rng_bit(&r);
        encode(&c, rows, info, cw);
        int fails = parity_failures(&c, cw);
        if (fails) {
            fprintf(stderr, "srg_frames: frame %d codeword fails %d checks\n", fr, fails);
            return 1;
        }

        /* Interleave to transmitted order */
        for (int i = 0; i < n; i++)
            tx[(i % cols) * rowsz + i / cols] = cw[i];

        /* Random symbols before the frame */
        for (int k = 1; k <= 3; k++) {
            if (psk8) {
                psk8_random(&r, &xi[k], &xq[k]);
                continue;
            }
            xi[k] = 1 - 2 * rng_bit(&r);
            xq[k] = 1 - 2 * rng_bit(&r);
        }

        /*
         * Draw the symbols that only the extra taps reach from a stream of
         * their own. The frame's stream then gives the same bits and noise
         * with and without extra taps, and the sets built before the extra
         * taps existed stay unchanged.
         */
        for (int k = 4; k <= OLDER_MAX; k++) {
            if (psk8) {
                psk8_random(&older, &xi[k], &xq[k]);
                continue;
            }
            xi[k] = 1 - 2 * rng_bit(&older);
            xq[k] = 1 - 2 * rng_bit(&older);
        }

        snprintf(path, sizeof path, "%s_%d.sym", out, fr);
        f = fopen(path, "w");
        if (!f)
            die("cannot write", path);

        /*
         * Send the preamble with noise from a third stream, so the data
         * samples of a frame draw the same noise with and without it.
         */
        for (int i = 0; i < pilots; i++) {
            int u = (seq >> (2 * ((i + PILOT_PREFIX) % PILOT_PERIOD))) & 3;
            xi[0] = 1 - 2 * (u & 1);
            xq[0] = 1 - 2 * (u >> 1);
            send(f, &t, mem, xi, xq, sqrt(var), gain, clean ? NULL : &pilot);
        }

        /* Send the data symbols */
        for (int sym = 0; sym < s; sym++) {
            if (psk8) {
                int label = tx[3 * sym] | tx[3 * sym + 1] << 1 | tx[3 * sym + 2] << 2;
                psk8_point(psk8_symbol[label], &xi[0], &xq[0]);
            } else {
                xi[0] = 1 - 2 * tx[2 * sym];
                xq[0] = 1 - 2 * tx[2 * sym + 1];
            }
            send(f, &t, mem, xi, xq, sqrt(var), gain, clean ? NULL : &r);
        }
        fclose(f);

        snprintf(path, sizeof path, "%s_%d.info", out, fr);
        f = fopen(path, "w");
        if (!f)
            die("cannot write", path);
        for (int w = 0; w < c.k / 32; w++) {
            uint32_t word = 0;
            for (int b = 0; b < 32; b++)
                word |= (uint32_t)info[32 * w + b] << b;
            fprintf(f, "%08x\n", word);
        }
        fclose(f);
    }
    free(rows);
    free(info);
    free(cw);
    free(tx);
    return 0;
}
