/* Code profiles and interleaver */

#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "srg_model.h"

#define HDR_ZDIV_MAX   8
#define HDR_NB_MIN     2
#define HDR_NB_MAX     64
#define HDR_MB_MAX     16
#define LAYER_EDGES    32
#define ENT_MASK       0x7fffu

uint32_t srg_code_hdr_word(const srg_code_t *code)
{
    uint32_t word = 0;

    word |= ((uint32_t)code->zdiv & 0xfu);
    word |= ((uint32_t)code->nb & 0x7fu) << 4;
    word |= ((uint32_t)code->mb & 0x1fu) << 11;
    word |= ((uint32_t)code->ilv & 0x3u) << 16;
    word |= ((uint32_t)code->scale & 0x1fu) << 18;
    word |= ((uint32_t)code->nent & 0x1ffu) << 23;
    return word;
}

void srg_code_from_hdr(srg_code_t *code, uint32_t hdr)
{
    code->zdiv = (int)(hdr & 0xfu);
    code->nb = (int)((hdr >> 4) & 0x7fu);
    code->mb = (int)((hdr >> 11) & 0x1fu);
    code->ilv = (int)((hdr >> 16) & 0x3u);
    code->scale = (int)((hdr >> 18) & 0x1fu);
    code->nent = (int)((hdr >> 23) & 0x1ffu);
}

int srg_ent_col(uint16_t ent)
{
    return ent & 0x3f;
}

int srg_ent_shift(uint16_t ent)
{
    return (ent >> 6) & 0xff;
}

int srg_ent_last(uint16_t ent)
{
    return (ent >> 14) & 1;
}

uint32_t srg_code_check(const srg_build_t *build, const srg_code_t *code)
{
    uint32_t err = 0;
    int z = code->zdiv * 32;
    int count = code->nent < SRG_MODEL_NENT_MAX ? code->nent : SRG_MODEL_NENT_MAX;
    int layers = 0;
    int edges = 0;
    uint64_t in_layer = 0;
    uint64_t used = 0;
    int col_limit;
    int e;
    int c;

    /* Check the header fields */
    if (code->zdiv == 0 || code->zdiv > HDR_ZDIV_MAX)
        err |= 1u << SRG_CHK_ZDIV;
    if (code->nb < HDR_NB_MIN || code->nb > HDR_NB_MAX)
        err |= 1u << SRG_CHK_NB;
    if (code->mb == 0 || code->mb > HDR_MB_MAX || code->mb >= code->nb)
        err |= 1u << SRG_CHK_MB;
    if (code->nb * code->zdiv * 32 > build->nmax)
        err |= 1u << SRG_CHK_NMAX;
    if (code->nent == 0 || code->nent > SRG_MODEL_NENT_MAX)
        err |= 1u << SRG_CHK_NENT;
    if (code->ilv == 3 || code->nb % (1 << code->ilv) != 0)
        err |= 1u << SRG_CHK_ILV;
    if (code->scale == 0 || code->scale > 16)
        err |= 1u << SRG_CHK_SCALE;

    /* Scan the entries layer by layer */
    for (e = 0; e < count; e++) {
        int col = srg_ent_col(code->ent[e]);

        if (col >= code->nb)
            err |= 1u << SRG_CHK_COL;
        if (srg_ent_shift(code->ent[e]) >= z)
            err |= 1u << SRG_CHK_SHIFT;
        if (in_layer & ((uint64_t)1 << col))
            err |= 1u << SRG_CHK_REPEAT;
        in_layer |= (uint64_t)1 << col;
        used |= (uint64_t)1 << col;
        edges++;
        if (edges > LAYER_EDGES)
            err |= 1u << SRG_CHK_ROW_DEG;
        if (srg_ent_last(code->ent[e])) {
            layers++;
            edges = 0;
            in_layer = 0;
        }
    }

    /* Check the layer count and the final mark */
    if (count == 0 || layers != code->mb || !srg_ent_last(code->ent[count - 1]))
        err |= 1u << SRG_CHK_LAYERS;

    /* Look for block columns that no entry uses */
    col_limit = code->nb < HDR_NB_MAX ? code->nb : HDR_NB_MAX;
    for (c = 0; c < col_limit; c++) {
        if (!(used & ((uint64_t)1 << c)))
            err |= 1u << SRG_CHK_UNUSED;
    }
    return err;
}

int srg_code_n(const srg_code_t *code)
{
    return code->nb * code->zdiv * 32;
}

int srg_code_k(const srg_code_t *code)
{
    return (code->nb - code->mb) * code->zdiv * 32;
}

int srg_ileave_pos(const srg_code_t *code, int i)
{
    int columns = (1 << code->ilv) * code->zdiv;
    int rows = srg_code_n(code) / columns;

    return (i % columns) * rows + i / columns;
}

void srg_isi_from_words(srg_isi_t *isi, uint32_t lo, uint32_t hi)
{
    int k;

    for (k = 0; k < 2; k++) {
        isi->hi[k] = (int8_t)(uint8_t)(lo >> (16 * k));
        isi->hq[k] = (int8_t)(uint8_t)(lo >> (16 * k + 8));
        isi->hi[k + 2] = (int8_t)(uint8_t)(hi >> (16 * k));
        isi->hq[k + 2] = (int8_t)(uint8_t)(hi >> (16 * k + 8));
    }
    memset(isi->xi, 0, sizeof isi->xi);
    memset(isi->xq, 0, sizeof isi->xq);
    isi->modulation = SRG_MOD_QPSK;
}

void srg_isi_extra_from_words(srg_isi_t *isi, uint32_t lo, uint32_t hi)
{
    int j;

    for (j = 0; j < 2; j++) {
        isi->xi[j] = (int8_t)(uint8_t)(lo >> (16 * j));
        isi->xq[j] = (int8_t)(uint8_t)(lo >> (16 * j + 8));
        isi->xi[j + 2] = (int8_t)(uint8_t)(hi >> (16 * j));
        isi->xq[j + 2] = (int8_t)(uint8_t)(hi >> (16 * j + 8));
    }
}

/* Read the next hex word of a case file, 1 at the end of the file */
static int read_word(FILE *file, uint32_t *word, int digits)
{
    char line[256];

    while (fgets(line, sizeof line, file)) {
        char *text = line;
        size_t len;
        size_t i;

        while (*text == ' ' || *text == '\t')
            text++;
        len = strlen(text);
        while (len > 0 && isspace((unsigned char)text[len - 1]))
            text[--len] = '\0';
        if (len == 0 || (text[0] == '/' && text[1] == '/'))
            continue;
        if ((int)len != digits)
            return -1;
        for (i = 0; i < len; i++) {
            if (!isxdigit((unsigned char)text[i]))
                return -1;
        }
        *word = (uint32_t)strtoul(text, NULL, 16);
        return 0;
    }
    return 1;
}

int srg_code_load_file(const char *path, srg_code_t *code)
{
    FILE *file = fopen(path, "r");
    uint32_t word;
    int e;

    if (!file) {
        fprintf(stderr, "srg_model: cannot open %s\n", path);
        return -1;
    }
    memset(code, 0, sizeof *code);
    if (read_word(file, &word, 8) != 0) {
        fprintf(stderr, "srg_model: %s: bad or missing header word\n", path);
        fclose(file);
        return -1;
    }
    srg_code_from_hdr(code, word);
    if (code->nent > SRG_MODEL_NENT_MAX) {
        fprintf(stderr, "srg_model: %s: NENT %d above %d\n", path, code->nent,
                SRG_MODEL_NENT_MAX);
        fclose(file);
        return -1;
    }
    for (e = 0; e < code->nent; e++) {
        if (read_word(file, &word, 4) != 0) {
            fprintf(stderr, "srg_model: %s: bad or missing entry %d\n", path, e);
            fclose(file);
            return -1;
        }
        code->ent[e] = (uint16_t)(word & ENT_MASK);
    }
    if (read_word(file, &word, 4) != 1) {
        fprintf(stderr, "srg_model: %s: text after entry NENT - 1\n", path);
        fclose(file);
        return -1;
    }
    fclose(file);
    return 0;
}

int srg_isi_load_file(const char *path, srg_isi_t *isi)
{
    FILE *file = fopen(path, "r");
    uint32_t lo;
    uint32_t hi;
    uint32_t extra_lo = 0;
    uint32_t extra_hi = 0;
    uint32_t rest;
    int status;

    if (!file) {
        fprintf(stderr, "srg_model: cannot open %s\n", path);
        return -1;
    }
    if (read_word(file, &lo, 8) != 0 || read_word(file, &hi, 8) != 0) {
        fprintf(stderr, "srg_model: %s: bad or missing tap words\n", path);
        fclose(file);
        return -1;
    }

    /* Read the optional extra tap words */
    status = read_word(file, &extra_lo, 8);
    if (status == 0 && read_word(file, &extra_hi, 8) != 0) {
        fprintf(stderr, "srg_model: %s: bad or missing fourth tap word\n", path);
        fclose(file);
        return -1;
    }
    if (status < 0 || (status == 0 && read_word(file, &rest, 8) != 1)) {
        fprintf(stderr, "srg_model: %s: text after the tap words\n", path);
        fclose(file);
        return -1;
    }
    fclose(file);
    srg_isi_from_words(isi, lo, hi);
    srg_isi_extra_from_words(isi, extra_lo, extra_hi);
    return 0;
}
