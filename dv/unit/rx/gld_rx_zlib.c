/* zlib's crc32 for the receive path testbenches, loaded at run time because the test
   runner passes C sources but no link options. */
#include <dlfcn.h>
#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned long (*crc32_fn)(unsigned long, const unsigned char *, unsigned int);

static crc32_fn zlib_crc32;

static crc32_fn lookup(void)
{
    if (!zlib_crc32) {
        void *library = dlopen("libz.so.1", RTLD_NOW);
        if (library) {
            zlib_crc32 = (crc32_fn)dlsym(library, "crc32");
        }
    }
    return zlib_crc32;
}

int gld_zlib_available(void)
{
    return lookup() != NULL;
}

/* zlib crc32(crc, buf, count) over the low count bytes of data, byte 0 first */
unsigned int gld_zlib_crc32(unsigned int crc, unsigned long long data, int count)
{
    unsigned char bytes[8];
    crc32_fn function = lookup();
    if (!function || count < 0 || count > 8) {
        fprintf(stderr, "gld_zlib_crc32: zlib not loaded\n");
        return 0;
    }
    for (int index = 0; index < 8; index++) {
        bytes[index] = (unsigned char)(data >> (8 * index));
    }
    return (unsigned int)function(crc, bytes, (unsigned int)count);
}

#ifdef __cplusplus
}
#endif
