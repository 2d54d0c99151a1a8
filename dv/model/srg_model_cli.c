/* Reference model command line */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "srg_model.h"

static void usage(void)
{
    fprintf(stderr,
            "usage: srg_model_cli --code F.code --isi F.isi --sym F.sym --desc HEX\n"
            "                     [--mem 2|3] [--out PREFIX] [--no-extra] [--8psk]\n"
            "                     [--est HEX [--seq HEX] [--profile-taps]]\n"
            "                     [--store-6bit | --tables E0,..,E15/D0,..,D15] [--counts]\n"
            "       srg_model_cli --check F.code [--mem 2|3]\n"
            "Decodes one frame. F.sym holds one sample a line as 4 hex digits (Q in the\n"
            "high byte). The bits words go to PREFIX.bits and the status word to\n"
            "PREFIX.stat, or both to standard output. --no-extra decodes with the\n"
            "extra taps of F.isi left out. --8psk decodes the frame as 8PSK, with\n"
            "ceil(N / 3) data samples.\n"
            "--est gives the ISI_EST value of the profile and --seq the pilot sequence\n"
            "(default 78CCB400). With ESTIMATE set, F.sym starts with the preamble, and\n"
            "EST_TAPS_LO, EST_TAPS_HI, EST_EXTRA_LO, EST_EXTRA_HI and EST_INFO go to\n"
            "PREFIX.est, or to standard output after the bits. --profile-taps decodes\n"
            "the data samples with the taps of F.isi whatever the mode.\n"
            "--store-6bit keeps the exchanged LLRs at 6 bits instead of coding them, and\n"
            "--tables codes them with other magnitude tables; both serve accuracy runs.\n"
            "--counts writes the counts of coded exchange writes to PREFIX.xc, or to\n"
            "standard output last: for the equalizer (E) and the decoder (D) each, the\n"
            "values at +/-31, the values on the tie below each level above 0, and how\n"
            "often each code was written, sign bit included.\n");
    exit(2);
}

/* Exchange tables from E0,..,E15/D0,..,D15, one magnitude a level */
static void set_tables(const char *text)
{
    int levels[2][SRG_XCODE_LEVELS];
    const char *at = text;
    int t;
    int q;

    for (t = 0; t < 2; t++) {
        for (q = 0; q < SRG_XCODE_LEVELS; q++) {
            char *end;
            char want = q + 1 < SRG_XCODE_LEVELS ? ',' : (t == 0 ? '/' : '\0');

            levels[t][q] = (int)strtol(at, &end, 10);
            if (end == at || *end != want)
                usage();
            at = end + (want != '\0');
        }
    }
    if (srg_xc_set_tables(levels[0], levels[1]) != 0) {
        fprintf(stderr, "srg_model_cli: tables %s are not zero first, rising and at most 31\n",
                text);
        exit(2);
    }
}

/* Write the counts of coded exchange writes, one direction a line */
static int write_counts(const char *out)
{
    FILE *file = stdout;
    int direction;
    int i;

    if (out) {
        char path[4096];

        snprintf(path, sizeof path, "%s.xc", out);
        file = fopen(path, "w");
        if (!file) {
            fprintf(stderr, "srg_model_cli: cannot write %s\n", path);
            return 1;
        }
    }
    for (direction = SRG_XC_FROM_EQ; direction <= SRG_XC_FROM_DEC; direction++) {
        const srg_xc_stats_t *stats = srg_xc_stats(direction);

        fprintf(file, "%c saturated %ld ties", direction == SRG_XC_FROM_EQ ? 'E' : 'D',
                stats->saturated);
        for (i = 1; i < SRG_XCODE_LEVELS; i++)
            fprintf(file, " %ld", stats->ties[i]);
        fprintf(file, " codes");
        for (i = 0; i < 2 * SRG_XCODE_LEVELS; i++)
            fprintf(file, " %ld", stats->codes[i]);
        fprintf(file, "\n");
    }
    if (out)
        fclose(file);
    return 0;
}

/* Read the samples of one frame, one 16-bit word a line */
static int read_samples(const char *path, int8_t *y, int max_samples)
{
    FILE *file = fopen(path, "r");
    char line[128];
    int count = 0;

    if (!file) {
        fprintf(stderr, "srg_model_cli: cannot open %s\n", path);
        exit(1);
    }
    while (fgets(line, sizeof line, file)) {
        char *end;
        unsigned long word;

        if (line[0] == '/' || line[0] == '\n' || line[0] == '\r')
            continue;
        word = strtoul(line, &end, 16);
        if (end == line || word > 0xffffu) {
            fprintf(stderr, "srg_model_cli: %s: bad sample line %d\n", path, count + 1);
            exit(1);
        }
        if (count >= max_samples) {
            fprintf(stderr, "srg_model_cli: %s: more than %d samples\n", path, max_samples);
            exit(1);
        }
        y[2 * count] = (int8_t)(uint8_t)(word & 0xff);
        y[2 * count + 1] = (int8_t)(uint8_t)(word >> 8);
        count++;
    }
    fclose(file);
    return count;
}

int main(int argc, char **argv)
{
    const char *code_path = NULL;
    const char *isi_path = NULL;
    const char *sym_path = NULL;
    const char *check_path = NULL;
    const char *out = NULL;
    unsigned long long desc = 0;
    int have_desc = 0;
    int no_extra = 0;
    int psk8 = 0;
    int profile_taps = 0;
    int counts = 0;
    uint32_t est_ctrl = 0;
    uint32_t seq = SRG_PILOT_SEQ_RESET;
    uint32_t est_words[SRG_EST_WORDS];
    srg_est_t est;
    int pilots;
    srg_build_t build = {3, SRG_MODEL_NMAX};
    srg_code_t code;
    srg_isi_t isi;
    srg_outcome_t outcome;
    static int8_t y[SRG_MODEL_NMAX + 2 * SRG_PILOT_MAX];
    static uint32_t bits[SRG_MODEL_NMAX / 32];
    unsigned long long status;
    FILE *bits_file = stdout;
    FILE *stat_file = stdout;
    int nsamples;
    int i;

    for (i = 1; i < argc; i++) {
        if (!strcmp(argv[i], "--no-extra")) {
            no_extra = 1;
            continue;
        }
        if (!strcmp(argv[i], "--store-6bit")) {
            srg_xc_set_full(1);
            continue;
        }
        if (!strcmp(argv[i], "--8psk")) {
            psk8 = 1;
            continue;
        }
        if (!strcmp(argv[i], "--counts")) {
            counts = 1;
            continue;
        }
        if (!strcmp(argv[i], "--profile-taps")) {
            profile_taps = 1;
            continue;
        }
        if (i + 1 >= argc)
            usage();
        if (!strcmp(argv[i], "--code"))
            code_path = argv[++i];
        else if (!strcmp(argv[i], "--isi"))
            isi_path = argv[++i];
        else if (!strcmp(argv[i], "--sym"))
            sym_path = argv[++i];
        else if (!strcmp(argv[i], "--check"))
            check_path = argv[++i];
        else if (!strcmp(argv[i], "--out"))
            out = argv[++i];
        else if (!strcmp(argv[i], "--desc")) {
            desc = strtoull(argv[++i], NULL, 16);
            have_desc = 1;
        } else if (!strcmp(argv[i], "--est"))
            est_ctrl = (uint32_t)strtoul(argv[++i], NULL, 16) & 0x33u;
        else if (!strcmp(argv[i], "--tables"))
            set_tables(argv[++i]);
        else if (!strcmp(argv[i], "--seq"))
            seq = (uint32_t)strtoul(argv[++i], NULL, 16);
        else if (!strcmp(argv[i], "--mem")) {
            build.isi_mem = atoi(argv[++i]);
            if (build.isi_mem != 2 && build.isi_mem != 3)
                usage();
            build.nmax = build.isi_mem == 3 ? SRG_MODEL_NMAX : 2048;
        } else {
            usage();
        }
    }

    /* Report the check mask of a profile */
    if (check_path) {
        if (srg_code_load_file(check_path, &code) != 0)
            return 1;
        printf("%04x\n", (unsigned)srg_code_check(&build, &code));
        return 0;
    }

    if (!code_path || !isi_path || !sym_path || !have_desc)
        usage();
    if (srg_code_load_file(code_path, &code) != 0 || srg_isi_load_file(isi_path, &isi) != 0)
        return 1;
    if (no_extra)
        srg_isi_extra_from_words(&isi, 0, 0);
    if (srg_code_check(&build, &code) != 0) {
        fprintf(stderr, "srg_model_cli: %s fails check %04x\n", code_path,
                (unsigned)srg_code_check(&build, &code));
        return 1;
    }
    pilots = srg_pilot_len(est_ctrl);
    nsamples = read_samples(sym_path, y, SRG_MODEL_NMAX / 2 + SRG_PILOT_MAX);
    if (psk8)
        isi.modulation = SRG_MOD_8PSK;
    if (nsamples != pilots + srg_frame_symbols(&isi, srg_code_n(&code))) {
        fprintf(stderr, "srg_model_cli: %s holds %d samples, the code and preamble need %d\n",
                sym_path, nsamples, pilots + srg_frame_symbols(&isi, srg_code_n(&code)));
        return 1;
    }

    /* Keep the profile's taps by decoding in mode 1, which still estimates */
    if (profile_taps && pilots)
        est_ctrl = (est_ctrl & ~3u) | SRG_EST_PUBLISH;

    /* Decode and assemble the status word */
    srg_xc_stats_clear();
    srg_frame_decode_pilot(&build, &code, &isi, est_ctrl, seq, (int)((desc >> 24) & 0xff),
                           (int)((desc >> 32) & 7) + 1, (int)((desc >> 36) & 3) + 1, y, bits, NULL,
                           &outcome, &est);
    status = desc & 0xffffu;
    status |= (unsigned long long)outcome.converged << 19;
    status |= (unsigned long long)outcome.outer << 20;
    status |= (unsigned long long)outcome.inner << 24;
    status |= (unsigned long long)outcome.unsat << 32;

    /* Write the results */
    if (out) {
        char path[4096];

        snprintf(path, sizeof path, "%s.bits", out);
        bits_file = fopen(path, "w");
        snprintf(path, sizeof path, "%s.stat", out);
        stat_file = fopen(path, "w");
        if (!bits_file || !stat_file) {
            fprintf(stderr, "srg_model_cli: cannot write %s.bits or .stat\n", out);
            return 1;
        }
    }
    fprintf(stat_file, "%016llx\n", status);
    for (i = 0; i < srg_code_k(&code) / 32; i++)
        fprintf(bits_file, "%08x\n", (unsigned)bits[i]);
    if (out) {
        fclose(bits_file);
        fclose(stat_file);
    }

    /* Write the estimate registers */
    if (pilots) {
        FILE *est_file = stdout;

        srg_est_words(&build, &est, (int)(desc & 0xffffu), est_words);
        if (out) {
            char path[4096];

            snprintf(path, sizeof path, "%s.est", out);
            est_file = fopen(path, "w");
            if (!est_file) {
                fprintf(stderr, "srg_model_cli: cannot write %s\n", path);
                return 1;
            }
        }
        for (i = 0; i < SRG_EST_WORDS; i++)
            fprintf(est_file, "%08x\n", (unsigned)est_words[i]);
        if (out)
            fclose(est_file);
    }

    /* Write the exchange counts */
    if (counts && write_counts(out) != 0)
        return 1;
    return 0;
}
